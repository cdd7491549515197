// Thin harness for the os_decoder unit test: the unit's per-cycle inputs in
// one vector and all its outputs in another, so that the bench writes and
// reads each once per cycle.
module tb_os_decoder
  import os_pkg::*;
#(
    parameter int unsigned OutW = 83
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  os_bus_cfg_t                   cfg_i,
    input  logic        [            3:0] ctl_i,   // {arm_start, change, cs, sclk}
    input  logic        [ot_pkg::TsW-1:0] ts_i,
    output logic        [       OutW-1:0] out_o
);

  logic                   idle;
  logic                   bit_valid;
  logic [       IdxW-1:0] idx;
  logic                   word_clr;
  logic                   xfer_clr;
  logic                   full;
  logic                   partial;
  logic                   stale;
  logic [   WordNumW-1:0] wnum;
  logic                   word_valid;
  logic [ot_pkg::TsW-1:0] ts_word;
  logic [       IdxW-1:0] count;
  logic                   sof;
  logic                   stray;
  logic                   stray_edge;
  logic [  StrayCntW-1:0] stray_cnt;

  os_decoder u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sclk_i      (ctl_i[0]),
      .cs_i        (ctl_i[1]),
      .cfg_i       (cfg_i),
      .change_i    (ctl_i[2]),
      .ts_i        (ts_i),
      .arm_start_i (ctl_i[3]),
      .idle_o      (idle),
      .bit_o       (bit_valid),
      .idx_o       (idx),
      .word_clr_o  (word_clr),
      .xfer_clr_o  (xfer_clr),
      .full_o      (full),
      .partial_o   (partial),
      .stale_o     (stale),
      .wnum_o      (wnum),
      .word_valid_o(word_valid),
      .ts_o        (ts_word),
      .count_o     (count),
      .sof_o       (sof),
      .stray_o     (stray),
      .stray_edge_o(stray_edge),
      .stray_cnt_o (stray_cnt)
  );

  // Fields from bit 0 up in the order of the port list (the bench's table).
  assign out_o = {
    stray_cnt,
    stray_edge,
    stray,
    sof,
    count,
    ts_word,
    word_valid,
    wnum,
    stale,
    partial,
    full,
    xfer_clr,
    word_clr,
    idx,
    bit_valid,
    idle
  };

endmodule
