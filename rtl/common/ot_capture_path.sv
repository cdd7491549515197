// Capture path shared by every block: the capture buffer, the capture
// controller and the AXI4 burst writer, wired to each other. A block's front
// end hands it hits and 64-bit records. Wiring and parameter checks only.
`include "ot_assert.svh"

module ot_capture_path
  import ot_pkg::*;
#(
    parameter int unsigned N_HIT = NHitDefault,
    parameter int unsigned PRE_DEPTH = PreDepthDefault,
    parameter int unsigned ITEM_MAX = 1,
    parameter int unsigned BURST_LEN = BurstLenDefault,
    parameter int unsigned MAX_OUTSTANDING = MaxOutstandingDefault,
    parameter logic [AxiIdW-1:0] AW_ID = AwIdDefault,
    parameter logic [3:0] AW_CACHE = AwCacheDefault,
    parameter logic [2:0] AW_PROT = AwProtDefault,
    parameter type axi_req_t = ot_pkg::axi_req_t,
    parameter type axi_rsp_t = ot_pkg::axi_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    arm_i,
    input  logic     [   N_HIT-1:0] hit_i,
    input  logic     [   N_HIT-1:0] inflight_i,
    input  logic                    push_i,
    input  rec_t                    push_rec_i,
    input  logic     [ItemLenW-1:0] push_len_i,
    input  logic                    push_capt_i,
    input  glb_cfg_t                glb_cfg_i,
    output logic     [     TsW-1:0] ts_o,
    output logic                    ts_clear_o,
    output logic                    arm_start_o,
    output logic                    capture_o,
    output logic                    fire_o,
    output axi_req_t                axi_req_o,
    input  axi_rsp_t                axi_rsp_i,
    output logic                    trig_o,
    output logic     [AxiAddrW-1:0] wr_ptr_o,
    output logic                    ovf_o,
    output logic                    bus_err_o,
    output logic                    busy_o,
    output logic                    wrap_o,
    output logic                    done_o,
    output logic     [AxiAddrW-1:0] trig_addr_o,
    output logic                    trig_addr_valid_o
);

  // Every lane may complete an item in the same cycles while the writer has
  // freed nothing yet, so the half of the buffer beyond the pre-trigger
  // records holds one item per lane, rounded up to a power of two.
  localparam int unsigned LaneRecs = N_HIT * ITEM_MAX;
  localparam int unsigned LaneRecsPow2 = 1 << $clog2(LaneRecs);
  localparam int unsigned RingHalf = (PRE_DEPTH > LaneRecsPow2) ? PRE_DEPTH : LaneRecsPow2;
  localparam int unsigned RingDepth = 2 * RingHalf;
  // Width of every buffer count and burst length.
  localparam int unsigned PTR_W = $clog2(RingDepth) + 1;

  // --------------------------------------------------- elaboration checks
  localparam bit NHitLegal = N_HIT >= 1;
  localparam bit PreDepthLegal = (PRE_DEPTH >= 1) && (PRE_DEPTH <= PreDepthDefault)
                                 && ((PRE_DEPTH & (PRE_DEPTH - 1)) == 0);
  // The buffer must fit the on-chip array limit.
  localparam bit RingLegal = RingDepth * RecW <= RingBitsMax;
  localparam bit BurstLenLegal = (BURST_LEN >= 1) && (BURST_LEN <= PRE_DEPTH)
                                 && (BURST_LEN <= AxiMaxBurstLen);
  localparam bit OutstandingLegal = (MAX_OUTSTANDING >= 1) && (MAX_OUTSTANDING <= 2);
  // Before the trigger the buffer may hold one item beyond pre_depth, so an
  // item must fit the pre-trigger half of the buffer.
  localparam bit ItemMaxLegal = (ITEM_MAX >= 1) && (ITEM_MAX <= ItemMaxLimit)
                                && (ITEM_MAX <= PRE_DEPTH);
  localparam bit ParamsLegal = NHitLegal && PreDepthLegal && BurstLenLegal && OutstandingLegal
                               && ItemMaxLegal && RingLegal;

  if (!NHitLegal) begin : g_bad_n_hit
    $fatal(1, "ot_capture_path: N_HIT must be at least 1");
  end
  if (!PreDepthLegal) begin : g_bad_pre_depth
    $fatal(1, "ot_capture_path: PRE_DEPTH must be a power of two, 1..32");
  end
  if (!BurstLenLegal) begin : g_bad_burst_len
    $fatal(1, "ot_capture_path: BURST_LEN must be 1..PRE_DEPTH and at most 256");
  end
  if (!OutstandingLegal) begin : g_bad_outstanding
    $fatal(1, "ot_capture_path: MAX_OUTSTANDING must be 1..2");
  end
  if (!ItemMaxLegal) begin : g_bad_item_max
    $fatal(1, "ot_capture_path: ITEM_MAX must be 1..4 and at most PRE_DEPTH");
  end
  if (!RingLegal) begin : g_bad_ring
    $fatal(1, "ot_capture_path: N_HIT x ITEM_MAX must be at most 32 (buffer over 4,096 bits)");
  end

  // ------------------------------------------------------------- signals
  cap_state_e                cap_state;
  glb_cfg_t                  glb_cfg;
  logic                      store;
  logic                      pretrig;
  logic                      drain;
  logic                      flush;
  logic                      flush_capt;
  logic       [AxiAddrW-1:0] ring_base;
  logic                      trig_lost;
  logic                      stored;
  logic                      stored_trig;
  logic                      dropped_trig;

  logic       [   PTR_W-1:0] avail;
  logic       [   PTR_W-1:0] held;
  logic       [    RecW-1:0] rd_data;
  logic                      ring_empty;
  logic                      rd_en;
  logic                      commit;
  logic       [   PTR_W-1:0] commit_len;
  logic                      wr_idle;
  logic                      wr_bus_err;

  // The state and the held count are for tests and debug only; the latched
  // ring base, trig_mode and the two counts are used inside the controller,
  // which latched them (the writer takes the base with its arm-cycle
  // pass-through).
  logic                      unused_status;
  assign unused_status = ^{cap_state, held, glb_cfg.ring_base, glb_cfg.trig_mode,
                           glb_cfg.post_count, glb_cfg.trig_count};

  // -------------------------------------------------------------- buffer
  ot_rec_ring #(
      .PRE_DEPTH(PRE_DEPTH),
      .ITEM_MAX (ITEM_MAX),
      .DEPTH    (RingDepth)
  ) u_rec_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (arm_start_o),
      .store_i       (store),
      .pretrig_i     (pretrig),
      .pre_depth_i   (glb_cfg.pre_depth),
      .push_i        (push_i),
      .push_rec_i    (push_rec_i),
      .push_len_i    (push_len_i),
      .rd_en_i       (rd_en),
      .commit_i      (commit),
      .commit_len_i  (commit_len),
      .push_capt_i   (push_capt_i),
      .flush_capt_i  (flush_capt),
      .avail_o       (avail),
      .held_o        (held),
      .rd_data_o     (rd_data),
      .empty_o       (ring_empty),
      .ovf_o         (ovf_o),
      .stored_o      (stored),
      .stored_trig_o (stored_trig),
      .dropped_trig_o(dropped_trig)
  );

  // ---------------------------------------------------------- controller
  ot_capture_ctrl #(
      .N_CH(N_HIT)
  ) u_capture_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arm_i         (arm_i),
      .hit_i         (hit_i),
      .glb_cfg_i     (glb_cfg_i),
      .wr_idle_i     (wr_idle),
      .ring_empty_i  (ring_empty),
      .bus_err_i     (wr_bus_err),
      .inflight_i    (inflight_i),
      .push_capt_i   (push_capt_i),
      .stored_i      (stored),
      .stored_trig_i (stored_trig),
      .dropped_trig_i(dropped_trig),
      .ts_o          (ts_o),
      .trig_o        (trig_o),
      .state_o       (cap_state),
      .arm_start_o   (arm_start_o),
      .ts_clear_o    (ts_clear_o),
      .glb_cfg_o     (glb_cfg),
      .store_o       (store),
      .pretrig_o     (pretrig),
      .drain_o       (drain),
      .flush_o       (flush),
      .busy_o        (busy_o),
      .capture_o     (capture_o),
      .fire_o        (fire_o),
      .flush_capt_o  (flush_capt),
      .done_o        (done_o),
      .ring_base_o   (ring_base),
      .trig_lost_o   (trig_lost)
  );

  // -------------------------------------------------------------- writer
  ot_axi_writer #(
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .PTR_W          (PTR_W),
      .AW_ID          (AW_ID),
      .AW_CACHE       (AW_CACHE),
      .AW_PROT        (AW_PROT),
      .axi_req_t      (axi_req_t),
      .axi_rsp_t      (axi_rsp_t)
  ) u_axi_writer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (arm_start_o),
      .ring_base_i      (ring_base),
      .ring_size_i      (glb_cfg.ring_size),
      .flush_timeout_i  (glb_cfg.flush_timeout),
      .drain_i          (drain),
      .flush_i          (flush),
      .avail_i          (avail),
      .rd_data_i        (rd_data),
      .axi_rsp_i        (axi_rsp_i),
      .trig_lost_i      (trig_lost),
      .rd_en_o          (rd_en),
      .commit_o         (commit),
      .commit_len_o     (commit_len),
      .axi_req_o        (axi_req_o),
      .wr_ptr_o         (wr_ptr_o),
      .bus_err_o        (wr_bus_err),
      .wrap_o           (wrap_o),
      .idle_o           (wr_idle),
      .trig_addr_o      (trig_addr_o),
      .trig_addr_valid_o(trig_addr_valid_o)
  );

  assign bus_err_o = wr_bus_err;

`ifndef SYNTHESIS
  // The checks above are warnings in Verilator, which a build with -Wno-fatal
  // passes; this stops such a simulation at time 0.
  initial begin
    assert (ParamsLegal)
    else $fatal(1, "ot_capture_path: illegal parameter set");
  end

  // The controller and the writer each pick the trigger record as the first
  // flagged record after the trigger; a flagged record written before it
  // would be the writer's trigger address but not the controller's count
  // start. The front end flags a record only for a firing event, which ends
  // PRETRIG before that record can be pushed.
  `OT_ASSERT(a_no_trig_record_pretrig, stored_trig |-> !pretrig)
  // The writer drains only after the trigger, and the flush of captured
  // frames after a disarm only in FLUSH.
  `OT_ASSERT(a_no_drain_pretrig, drain |-> !pretrig)
  `OT_ASSERT(a_flush_capt_only_flush, !flush_capt || flush)
  // A burst in flight keeps the block busy, so an integrator who waits for
  // busy_o low never cuts a burst.
  `OT_ASSERT(a_busy_while_bursts, !wr_idle |-> busy_o)
  // Nothing is written into the buffer once the capture is done.
  `OT_ASSERT(a_nothing_stored_when_done, done_o |-> !stored)
`endif

endmodule
