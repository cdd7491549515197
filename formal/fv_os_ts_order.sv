// Formal wrapper for the timestamp order of os_decoder behind the line filter
// of its clock: the timestamps of consecutive words never decrease, modulo
// the record's wrap, for any waveform, any settings in any cycle and any arm.

module fv_os_ts_order
  import os_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        sclk_sync_i,
    input logic        cs_i,
    input os_bus_cfg_t cfg_i,
    input logic        change_i,
    input logic        arm_start_i
);

  localparam int unsigned TsW = ot_pkg::TsW;
  localparam int unsigned GapW = 8;
  localparam logic [GapW-1:0] GapMax = '1;
  // A later word's correction exceeds an earlier one's by at most the
  // longest filter length.
  localparam logic [RecTsW-1:0] LenMax = RecTsW'((1 << FilterLenW) - 1);

  logic                 sclk_cond;
  // Unused: the order is proved for any length history, with or without the
  // block's rule that a length changes only while no filter holds a change.
  logic                 sclk_holds;
  logic                 idle_o;
  logic                 bit_o;
  logic [     IdxW-1:0] idx_o;
  logic                 word_clr_o;
  logic                 xfer_clr_o;
  logic                 full_o;
  logic                 partial_o;
  logic                 stale_o;
  logic [ WordNumW-1:0] wnum_o;
  logic                 word_valid_o;
  logic [      TsW-1:0] ts_o;
  logic [     IdxW-1:0] count_o;
  logic                 sof_o;
  logic                 stray_o;
  logic                 stray_edge_o;
  logic [StrayCntW-1:0] stray_cnt_o;
  logic [      TsW-1:0] ts_q;

  // The synchronized clock, the conditioned chip select, the settings with
  // their change strobe and the arm strobe are free: the filter length may
  // change in any cycle, in a transfer or not, as may every other setting.
  // Only the clock's filter matters for the order; it reads the same length.
  os_line_filter u_filter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (sclk_sync_i),
      .len_i  (cfg_i.filter_len),
      .line_o (sclk_cond),
      .holds_o(sclk_holds)
  );

  os_decoder dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sclk_i      (sclk_cond),
      .cs_i        (cs_i),
      .cfg_i       (cfg_i),
      .change_i    (change_i),
      .ts_i        (ts_q),
      .arm_start_i (arm_start_i),
      .idle_o      (idle_o),
      .bit_o       (bit_o),
      .idx_o       (idx_o),
      .word_clr_o  (word_clr_o),
      .xfer_clr_o  (xfer_clr_o),
      .full_o      (full_o),
      .partial_o   (partial_o),
      .stale_o     (stale_o),
      .wnum_o      (wnum_o),
      .word_valid_o(word_valid_o),
      .ts_o        (ts_o),
      .count_o     (count_o),
      .sof_o       (sof_o),
      .stray_o     (stray_o),
      .stray_edge_o(stray_edge_o),
      .stray_cnt_o (stray_cnt_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The controller's time base: 0 in the cycle after an arm, one count per
  // cycle, wrapping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else if (arm_start_i) begin
      ts_q <= '0;
    end else begin
      ts_q <= ts_q + 1'b1;
    end
  end

  // ------------------------------------------------------------ reference
  // The spec's correction: 2 + the shorter of this cycle's and the previous
  // cycle's length (0 in reset). A first bit since the last arm (not in an
  // arm cycle), the cycles since it and its correction; the cycles since the
  // last clock edge the decoder saw (from reset), all saturating.
  logic [FilterLenW-1:0] len_prev_q;
  logic [FilterLenW-1:0] len_least;
  logic [      GapW-1:0] corr;
  logic                  first_bit;
  logic                  clk_edge;
  logic                  have_q;
  logic [      GapW-1:0] gap_q;
  logic [      GapW-1:0] corr_prev_q;
  logic [      GapW-1:0] since_edge_q;
  assign len_least = (cfg_i.filter_len < len_prev_q) ? cfg_i.filter_len : len_prev_q;
  assign corr      = GapW'(ot_pkg::TsSyncLatency) + GapW'(len_least);
  assign first_bit = dut.first_bit;
  assign clk_edge  = dut.edge_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_prev_q   <= '0;
      have_q       <= 1'b0;
      gap_q        <= '0;
      corr_prev_q  <= '0;
      since_edge_q <= '0;
    end else begin
      len_prev_q <= cfg_i.filter_len;
      if (arm_start_i) begin
        have_q <= 1'b0;
      end else if (first_bit) begin
        have_q <= 1'b1;
      end
      if (first_bit) begin
        gap_q       <= GapW'(1);
        corr_prev_q <= corr;
      end else if (gap_q != GapMax) begin
        gap_q <= gap_q + 1'b1;
      end
      if (clk_edge) begin
        since_edge_q <= GapW'(1);
      end else if (since_edge_q != GapMax) begin
        since_edge_q <= since_edge_q + 1'b1;
      end
    end
  end

  // The record's part of the previous word's timestamp, as the decoder
  // still gave it in the first-bit cycle of the next word.
  logic [RecTsW-1:0] rec_ts_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_ts_prev_q <= '0;
    end else if (first_bit) begin
      rec_ts_prev_q <= ts_o[RecTsW-1:0];
    end
  end

  logic              near;
  logic [RecTsW-1:0] rec_step;
  assign near     = have_q && (gap_q != GapMax);
  assign rec_step = ts_o[RecTsW-1:0] - rec_ts_prev_q;

  // ------------------------------------------------------------ properties
  // Consecutive first bits fewer than 255 cycles apart: the record's
  // timestamp steps up by at most the cycles between them plus the longest
  // filter, never down (a decrease would wrap to the top of the range). Far
  // apart, the corrections, 2 to 17, cannot undo the gap.
  p_ts_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(
      rst_ni && first_bit && near
  ) || (rec_step <= (RecTsW'($past(
      gap_q
  )) + LenMax))));

  // ------------------------------------------------------------ lemmas
  // The decoder's previous length and timestamp agree with the reference; the
  // previous first bit was a clock edge; a count in the filter never exceeds
  // the cycles since the last edge, and no edge comes sooner than the least
  // length (the filter's proved row, needed here as the induction's step).
  h_len_prev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dut.len_prev_q == len_prev_q));
  h_ts_prev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!near || (dut.ts_word_q == (ts_q - TsW'(
      gap_q) - TsW'(corr_prev_q)))));
  h_edge_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!near || (since_edge_q <= gap_q)));
  h_count_since_edge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (since_edge_q >= GapW'(u_filter.cnt_q)));
  h_corr_prev_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!near || ((corr_prev_q >= GapW'(
      ot_pkg::TsSyncLatency)) && (corr_prev_q <= GapW'(ot_pkg::TsSyncLatency) + GapW'(LenMax)))));
  h_edge_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!clk_edge || (since_edge_q >= GapW'(
      len_least))));

  // ------------------------------------------------------------ reachability
  // The case the rule is for: a first bit in the first cycle of a grown
  // length, shortly after the previous word's first bit; and words close
  // together under a shrink.
  c_first_bit_after_growth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (first_bit && near && (cfg_i.filter_len ==
      4'd15) && (len_prev_q == 4'd1)));
  c_first_bit_after_shrink :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (first_bit && near && (cfg_i.filter_len ==
      4'd0) && (len_prev_q == 4'd15)));

endmodule
