// odeon-spi top: SPI line conditioning, decoder, MOSI and MISO lanes,
// trigger matcher, configuration shadow and record packer, with the shared
// capture path (capture buffer, controller and AXI4 burst writer). Wiring
// and elaboration-time parameter checks only.
`include "ot_assert.svh"

module odeon_spi
  import ot_pkg::*;
  import os_pkg::*;
#(
    parameter int unsigned PRE_DEPTH = PreDepthDefault,
    parameter int unsigned BURST_LEN = BurstLenDefault,
    parameter int unsigned MAX_OUTSTANDING = MaxOutstandingDefault,
    parameter logic [AxiIdW-1:0] AW_ID = AwIdDefault,
    parameter logic [3:0] AW_CACHE = AwCacheDefault,
    parameter logic [2:0] AW_PROT = AwProtDefault,
    parameter type cfg_t = os_pkg::os_cfg_t,
    parameter type axi_req_t = ot_pkg::axi_req_t,
    parameter type axi_rsp_t = ot_pkg::axi_rsp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     sclk_i,
    input  logic                     cs_ni,
    input  logic                     mosi_i,
    input  logic                     miso_i,
    input  cfg_t                     cfg_i,
    input  logic                     cfg_apply_i,
    input  logic                     arm_i,
    output logic                     trig_o,
    output axi_req_t                 axi_req_o,
    input  axi_rsp_t                 axi_rsp_i,
    output logic     [ AxiAddrW-1:0] wr_ptr_o,
    output logic                     ovf_o,
    output logic                     bus_err_o,
    output logic                     busy_o,
    output logic                     wrap_o,
    output logic                     done_o,
    output logic     [ AxiAddrW-1:0] trig_addr_o,
    output logic                     trig_addr_valid_o,
    output logic     [StrayCntW-1:0] stray_cnt_o
);

  // One trigger matcher: the capture path has a single hit input.
  localparam int unsigned NHit = 1;
  // Synchronizer bit of each bus line.
  localparam int unsigned LineSclk = 0;
  localparam int unsigned LineCs = 1;
  localparam int unsigned LineMosi = 2;
  localparam int unsigned LineMiso = 3;
  localparam int unsigned NLines = 4;

  // --------------------------------------------------- elaboration checks
  // PRE_DEPTH, BURST_LEN and MAX_OUTSTANDING are checked by the capture path;
  // a word is an item of two records, which a buffer of PRE_DEPTH 1 cannot
  // carry across the trigger, so this block needs PRE_DEPTH 2 or more.
  localparam bit CfgLegal = $bits(cfg_t) == $bits(os_cfg_t);
  localparam bit RecLegal = $bits(os_rec_t) == RecW;
  localparam bit PreDepthLegal = PRE_DEPTH >= OsItemMax;
  localparam bit ParamsLegal = CfgLegal && RecLegal && PreDepthLegal;

  if (!CfgLegal) begin : g_bad_cfg
    $fatal(1, "odeon_spi: cfg_t must be os_cfg_t");
  end
  if (!RecLegal) begin : g_bad_rec
    $fatal(1, "odeon_spi: the SPI record must be one 64-bit beat");
  end
  if (!PreDepthLegal) begin : g_bad_pre_depth
    $fatal(1, "odeon_spi: PRE_DEPTH must be 2..32 (a word is an item of two records)");
  end

  // ------------------------------------------------------------- signals
  logic        [  NLines-1:0] line_sync;
  logic        [  NLines-1:0] line_cond;
  logic        [  NLines-1:0] line_holds;
  logic                       bus_idle;

  os_bus_cfg_t                bus_cfg;
  glb_cfg_t                   pend_glb;
  logic                       pend;
  logic                       adopt;
  logic                       change;

  logic                       dec_idle;
  logic                       dec_bit;
  logic        [    IdxW-1:0] dec_idx;
  logic                       word_clr;
  logic                       xfer_clr;
  logic                       word_full;
  logic                       word_partial;
  logic                       word_stale;
  logic        [WordNumW-1:0] wnum;
  logic                       word_valid;
  logic        [     TsW-1:0] word_ts;
  logic        [    IdxW-1:0] word_count;
  logic                       word_sof;
  logic                       word_stray;
  logic                       stray_edge;

  logic        [   WordW-1:0] mosi_data;
  logic        [   WordW-1:0] miso_data;
  logic        [PatWords-1:0] mosi_match;
  logic        [PatWords-1:0] miso_match;
  logic                       hit;
  logic                       word_trigger;
  os_word_t                   word;

  logic                       push;
  os_rec_t                    push_rec;
  logic        [ItemLenW-1:0] push_len;
  logic                       push_capt;
  logic                       inflight;

  logic        [     TsW-1:0] ts;
  logic                       arm_start;
  logic                       ts_clear;
  logic                       capture;
  logic                       fire;

  // The pending flag, adoption strobe and stray strobe are for tests and
  // debug only, and the decoder's window replaces ts_clear for SPI words.
  logic                       unused_status;
  assign unused_status = ^{pend, adopt, stray_edge, ts_clear};

  // ---------------------------------------------------- line conditioning
  ot_sync_2ff #(
      .WIDTH      (NLines),
      .RESET_VALUE('1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({miso_i, mosi_i, cs_ni, sclk_i}),
      .q_o   (line_sync)
  );

  for (genvar line = 0; line < NLines; line++) begin : g_filter
    os_line_filter u_filter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .line_i (line_sync[line]),
        .len_i  (bus_cfg.filter_len),
        .line_o (line_cond[line]),
        .holds_o(line_holds[line])
    );
  end

  // A changed setting is adopted only with the decoder at its idle point and
  // no line change inside a filter, so every change passes its filter under
  // one length and the lines keep their relative timing.
  assign bus_idle = dec_idle && (line_holds == '0);

  // ------------------------------------------------------- configuration
  os_cfg_shadow #(
      .cfg_t(cfg_t)
  ) u_cfg_shadow (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg_i),
      .apply_i  (cfg_apply_i),
      .idle_i   (bus_idle),
      .pend_o   (pend),
      .adopt_o  (adopt),
      .change_o (change),
      .bus_cfg_o(bus_cfg),
      .glb_cfg_o(pend_glb)
  );

  // ------------------------------------------------ decoder, lanes, match
  os_decoder u_decoder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sclk_i      (line_cond[LineSclk]),
      .cs_i        (line_cond[LineCs]),
      .cfg_i       (bus_cfg),
      .change_i    (change),
      .ts_i        (ts),
      .arm_start_i (arm_start),
      .idle_o      (dec_idle),
      .bit_o       (dec_bit),
      .idx_o       (dec_idx),
      .word_clr_o  (word_clr),
      .xfer_clr_o  (xfer_clr),
      .full_o      (word_full),
      .partial_o   (word_partial),
      .stale_o     (word_stale),
      .wnum_o      (wnum),
      .word_valid_o(word_valid),
      .ts_o        (word_ts),
      .count_o     (word_count),
      .sof_o       (word_sof),
      .stray_o     (word_stray),
      .stray_edge_o(stray_edge),
      .stray_cnt_o (stray_cnt_o)
  );

  os_lane u_lane_mosi (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (line_cond[LineMosi]),
      .pat_i  (bus_cfg.pat_mosi),
      .mask_i (bus_cfg.mask_mosi),
      .bit_i  (dec_bit),
      .idx_i  (dec_idx),
      .clr_i  (word_clr),
      .data_o (mosi_data),
      .match_o(mosi_match)
  );

  os_lane u_lane_miso (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (line_cond[LineMiso]),
      .pat_i  (bus_cfg.pat_miso),
      .mask_i (bus_cfg.mask_miso),
      .bit_i  (dec_bit),
      .idx_i  (dec_idx),
      .clr_i  (word_clr),
      .data_o (miso_data),
      .match_o(miso_match)
  );

  os_trig_match u_trig_match (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (bus_cfg),
      .clear_i     (xfer_clr),
      .full_i      (word_full),
      .partial_i   (word_partial),
      .stale_i     (word_stale),
      .wnum_i      (wnum),
      .mosi_match_i(mosi_match),
      .miso_match_i(miso_match),
      .fire_i      (fire),
      .hit_o       (hit),
      .trigger_o   (word_trigger)
  );

  // ------------------------------------------------------------- records
  always_comb begin
    word         = '0;
    word.ts      = word_ts;
    word.mosi    = mosi_data;
    word.miso    = miso_data;
    word.count   = word_count;
    word.partial = word_partial;
    word.sof     = word_sof;
    word.stray   = word_stray;
    word.trigger = word_trigger;
  end

  os_rec_pack u_rec_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_i      (word),
      .capture_i   (capture),
      .rec_lines_i (bus_cfg.rec_lines),
      .push_o      (push),
      .push_rec_o  (push_rec),
      .push_len_o  (push_len),
      .push_capt_o (push_capt),
      .inflight_o  (inflight)
  );

  // -------------------------------------------------------- capture path
  // The SPI record has the shared fields at the shared positions, so the
  // buffer takes it as its own record type. A word is one item of up to two
  // records, kept or dropped whole.
  ot_capture_path #(
      .N_HIT          (NHit),
      .PRE_DEPTH      (PRE_DEPTH),
      .ITEM_MAX       (OsItemMax),
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .AW_ID          (AW_ID),
      .AW_CACHE       (AW_CACHE),
      .AW_PROT        (AW_PROT),
      .axi_req_t      (axi_req_t),
      .axi_rsp_t      (axi_rsp_t)
  ) u_capture_path (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .arm_i            (arm_i),
      .hit_i            (hit),
      .inflight_i       (inflight),
      .push_i           (push),
      .push_rec_i       (rec_t'(push_rec)),
      .push_len_i       (push_len),
      .push_capt_i      (push_capt),
      .glb_cfg_i        (pend_glb),
      .ts_o             (ts),
      .ts_clear_o       (ts_clear),
      .arm_start_o      (arm_start),
      .capture_o        (capture),
      .fire_o           (fire),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .trig_o           (trig_o),
      .wr_ptr_o         (wr_ptr_o),
      .ovf_o            (ovf_o),
      .bus_err_o        (bus_err_o),
      .busy_o           (busy_o),
      .wrap_o           (wrap_o),
      .done_o           (done_o),
      .trig_addr_o      (trig_addr_o),
      .trig_addr_valid_o(trig_addr_valid_o)
  );

`ifndef SYNTHESIS
  // The checks above are warnings in Verilator, which a build with -Wno-fatal
  // passes; this stops such a simulation at time 0.
  initial begin
    assert (ParamsLegal)
    else $fatal(1, "odeon_spi: illegal parameter set");
  end

  // The shared fields of the SPI record sit where the shared units read and
  // write them: one probe record per field, checked against odeon-trig's.
  localparam os_rec_t ProbeTrigger = '{trigger: 1'b1, default: '0};
  localparam os_rec_t ProbeLost = '{lost: 1'b1, default: '0};
  localparam os_rec_t ProbeLostCount = '{lost_count: '1, default: '0};
  localparam os_rec_t ProbeItemCont = '{item_cont: 1'b1, default: '0};
  localparam rec_t SharedTrigger = '{trigger: 1'b1, default: '0};
  localparam rec_t SharedLost = '{lost: 1'b1, default: '0};
  localparam rec_t SharedLostCount = '{lost_count: '1, default: '0};
  localparam rec_t SharedItemCont = '{item_cont: 1'b1, default: '0};
  initial begin
    assert (RecW'(ProbeTrigger) == RecW'(SharedTrigger) && RecW'(ProbeLost) == RecW'(SharedLost)
            && RecW'(ProbeLostCount) == RecW'(SharedLostCount)
            && RecW'(ProbeItemCont) == RecW'(SharedItemCont)
            && OsRecTriggerBit == ot_pkg::RecTriggerBit && OsRecLostBit == ot_pkg::RecLostBit
            && OsRecLostCountLsb == ot_pkg::RecLostCountLsb
            && OsRecItemContBit == ot_pkg::RecItemContBit && OsItemMax <= ot_pkg::ItemMaxLimit)
    else $fatal(1, "odeon_spi: record fields off the shared positions");
  end

  // ------------------------------------------------- timestamp order
  // Per-line timestamp order for every input: a word's first bit is a clock
  // edge from the filter, which never shows an edge sooner than the least
  // length the decoder corrects by, after the previous one. So for first
  // bits fewer than 255 cycles apart in one time base (no arm between), the
  // record's timestamp steps up by at most the cycles between them plus the
  // longest filter, never down; further apart, the corrections (2 to 17)
  // cannot undo the gap.
  localparam int unsigned SvaGapW = 8;
  localparam logic [SvaGapW-1:0] SvaGapMax = '1;
  localparam logic [RecTsW-1:0] SvaLenMax = RecTsW'((1 << FilterLenW) - 1);
  logic               sva_first_bit;
  logic               sva_have_q;
  logic [SvaGapW-1:0] sva_gap_q;
  logic [SvaGapW-1:0] sva_gap_at_first_q;
  logic [ RecTsW-1:0] sva_ts_prev_q;
  logic               sva_near;
  logic [   IdxW-1:0] sva_first_idx;
  logic [ RecTsW-1:0] sva_ts_step;
  logic [ RecTsW-1:0] sva_step_max;
  assign sva_first_idx = bus_cfg.lsb_first ? '0 : IdxW'(bus_cfg.width - 1'b1);
  assign sva_first_bit = dec_bit && (dec_idx == sva_first_idx);
  assign sva_near = sva_have_q && (sva_gap_q != SvaGapMax);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_have_q         <= 1'b0;
      sva_gap_q          <= '0;
      sva_gap_at_first_q <= '0;
      sva_ts_prev_q      <= '0;
    end else begin
      if (arm_start) begin
        sva_have_q <= 1'b0;
      end else if (sva_first_bit) begin
        sva_have_q <= 1'b1;
      end
      if (sva_first_bit) begin
        sva_gap_q          <= SvaGapW'(1);
        sva_gap_at_first_q <= sva_gap_q;
        sva_ts_prev_q      <= word_ts[RecTsW-1:0];
      end else if (sva_gap_q != SvaGapMax) begin
        sva_gap_q <= sva_gap_q + 1'b1;
      end
    end
  end
  assign sva_ts_step  = word_ts[RecTsW-1:0] - sva_ts_prev_q;
  assign sva_step_max = RecTsW'(sva_gap_at_first_q) + SvaLenMax;
  `OT_ASSERT(a_ts_order, sva_first_bit && sva_near |=> (sva_ts_step <= sva_step_max))

  // A changing adoption comes only while every filter's output equals its
  // synchronized line, so in the first cycle of the new settings no filter
  // of length 1 or more moves its output.
  `OT_ASSERT(a_change_filters_empty, change |-> (line_sync == line_cond))
  `OT_ASSERT(a_change_no_edge, change |=> ((bus_cfg.filter_len == '0) || $stable(line_cond)))

  // A trigger bit is set only on a word whose hit is part of a firing event,
  // and trig_o rises only one clock after a hit.
  `OT_ASSERT(a_trigger_fires, (word_valid && word_trigger) |-> (hit && fire))
  `OT_ASSERT(a_trig_after_hit, ($past(rst_ni) && trig_o && !$past(trig_o)) |-> $past(hit))
`endif

endmodule
