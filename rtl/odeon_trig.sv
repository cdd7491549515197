// odeon-trig top: N_CH UART receive and trigger channels, the configuration
// shadow, record packer, capture buffer, capture controller and AXI4 burst
// writer. Wiring and elaboration-time parameter checks only.
`include "ot_assert.svh"

module odeon_trig
  import ot_pkg::*;
#(
    parameter int unsigned N_CH = NChDefault,
    parameter int unsigned OVERSAMPLE = OversampleDefault,
    parameter int unsigned ACC_W = AccWDefault,
    parameter int unsigned PRE_DEPTH = PreDepthDefault,
    parameter int unsigned BURST_LEN = BurstLenDefault,
    parameter int unsigned MAX_OUTSTANDING = MaxOutstandingDefault,
    parameter logic [AxiIdW-1:0] AW_ID = AwIdDefault,
    parameter logic [3:0] AW_CACHE = AwCacheDefault,
    parameter logic [2:0] AW_PROT = AwProtDefault,
    parameter type cfg_t = ot_pkg::cfg_t,
    parameter type axi_req_t = ot_pkg::axi_req_t,
    parameter type axi_rsp_t = ot_pkg::axi_rsp_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic     [    N_CH-1:0] rx_i,
    input  cfg_t                    cfg_i,
    input  logic                    cfg_apply_i,
    input  logic                    arm_i,
    output logic                    trig_o,
    output axi_req_t                axi_req_o,
    input  axi_rsp_t                axi_rsp_i,
    output logic     [AxiAddrW-1:0] wr_ptr_o,
    output logic                    ovf_o,
    output logic                    bus_err_o,
    output logic                    busy_o,
    output logic                    wrap_o,
    output logic                    done_o,
    output logic     [AxiAddrW-1:0] trig_addr_o,
    output logic                    trig_addr_valid_o
);

  // Width of every buffer count and burst length.
  localparam int unsigned PTR_W = $clog2(2 * PRE_DEPTH) + 1;
  // The buffer is 2 x PRE_DEPTH records and must fit the on-chip array limit.
  localparam int unsigned ArrayBitsMax = 4096;

  // --------------------------------------------------- elaboration checks
  localparam bit OversampleLegal = (OVERSAMPLE == 8) || (OVERSAMPLE == 16);
  localparam bit NChLegal = (N_CH >= 1) && (N_CH <= 8);
  localparam bit PreDepthLegal = (PRE_DEPTH >= 1) && (2 * PRE_DEPTH * RecW <= ArrayBitsMax)
                                 && ((PRE_DEPTH & (PRE_DEPTH - 1)) == 0);
  localparam bit BurstLenLegal = (BURST_LEN >= 1) && (BURST_LEN <= PRE_DEPTH)
                                 && (BURST_LEN <= AxiMaxBurstLen);
  localparam bit OutstandingLegal = (MAX_OUTSTANDING >= 1) && (MAX_OUTSTANDING <= 2);
  localparam bit AccWLegal = (ACC_W >= AccWMin) && (ACC_W <= AccWMax) && ($bits(
      cfg_i.ch[0].baud_inc
  ) == AccWMax);
  localparam bit CfgChLegal = $size(cfg_i.ch) == N_CH;
  localparam bit ParamsLegal = OversampleLegal && NChLegal && PreDepthLegal && BurstLenLegal
                               && OutstandingLegal && AccWLegal && CfgChLegal;

  if (!OversampleLegal) begin : g_bad_oversample
    $fatal(1, "odeon_trig: OVERSAMPLE must be 8 or 16");
  end
  if (!NChLegal) begin : g_bad_n_ch
    $fatal(1, "odeon_trig: N_CH must be 1..8");
  end
  if (!PreDepthLegal) begin : g_bad_pre_depth
    $fatal(1, "odeon_trig: PRE_DEPTH must be a power of two, 1..32");
  end
  if (!BurstLenLegal) begin : g_bad_burst_len
    $fatal(1, "odeon_trig: BURST_LEN must be 1..PRE_DEPTH and at most 256");
  end
  if (!OutstandingLegal) begin : g_bad_outstanding
    $fatal(1, "odeon_trig: MAX_OUTSTANDING must be 1..2");
  end
  if (!AccWLegal) begin : g_bad_acc_w
    $fatal(1, "odeon_trig: ACC_W must be 16..32 and cfg_t's baud_inc 32 bits wide");
  end
  if (!CfgChLegal) begin : g_bad_cfg_ch
    $fatal(1, "odeon_trig: cfg_t must hold N_CH channel configurations");
  end

  // ------------------------------------------------------------- signals
  cfg_t                      pend_cfg;
  logic       [    N_CH-1:0] pend;
  logic       [    N_CH-1:0] adopt;

  logic       [    N_CH-1:0] hit;
  logic       [    N_CH-1:0] inflight;
  logic       [    N_CH-1:0] frame_valid;
  logic       [    N_CH-1:0] frame_ready;
  frame_t     [    N_CH-1:0] frame;

  logic                      push;
  rec_t                      push_rec;
  logic                      push_capt;
  logic                      stored;
  logic                      stored_trig;
  logic                      dropped_trig;
  logic                      trig_lost;

  logic       [     TsW-1:0] ts;
  cap_state_e                cap_state;
  logic                      arm_start;
  logic                      ts_clear;
  glb_cfg_t                  glb_cfg;
  logic                      store;
  logic                      pretrig;
  logic                      drain;
  logic                      flush;
  logic                      capture;
  logic                      fire;
  logic                      flush_capt;
  logic       [AxiAddrW-1:0] ring_base;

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

  // ------------------------------------------------------- configuration
  ot_cfg_shadow #(
      .N_CH (N_CH),
      .cfg_t(cfg_t)
  ) u_cfg_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg_i     (cfg_i),
      .apply_i   (cfg_apply_i),
      .adopt_i   (adopt),
      .pend_o    (pend),
      .pend_cfg_o(pend_cfg)
  );

  // ------------------------------------------------------------ channels
  for (genvar ch = 0; ch < N_CH; ch++) begin : g_ch
    ot_channel #(
        .OVERSAMPLE(OVERSAMPLE),
        .ACC_W     (ACC_W)
    ) u_channel (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .rx_i         (rx_i[ch]),
        .pend_cfg_i   (pend_cfg.ch[ch]),
        .pend_i       (pend[ch]),
        .ts_i         (ts),
        .ts_clear_i   (ts_clear),
        .capture_i    (capture),
        .fire_i       (fire),
        .frame_ready_i(frame_ready[ch]),
        .adopt_o      (adopt[ch]),
        .hit_o        (hit[ch]),
        .inflight_o   (inflight[ch]),
        .frame_valid_o(frame_valid[ch]),
        .frame_o      (frame[ch])
    );
  end

  // ------------------------------------------------------ records, buffer
  ot_rec_pack #(
      .N_CH(N_CH)
  ) u_rec_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .frame_valid_i(frame_valid),
      .frame_i      (frame),
      .frame_ready_o(frame_ready),
      .push_o       (push),
      .push_rec_o   (push_rec),
      .push_capt_o  (push_capt)
  );

  ot_rec_ring #(
      .PRE_DEPTH(PRE_DEPTH)
  ) u_rec_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (arm_start),
      .store_i       (store),
      .pretrig_i     (pretrig),
      .pre_depth_i   (glb_cfg.pre_depth),
      .push_i        (push),
      .push_rec_i    (push_rec),
      .rd_en_i       (rd_en),
      .commit_i      (commit),
      .commit_len_i  (commit_len),
      .push_capt_i   (push_capt),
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
      .N_CH(N_CH)
  ) u_capture_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arm_i         (arm_i),
      .hit_i         (hit),
      .glb_cfg_i     (pend_cfg.glb),
      .wr_idle_i     (wr_idle),
      .ring_empty_i  (ring_empty),
      .bus_err_i     (wr_bus_err),
      .inflight_i    (inflight),
      .push_capt_i   (push_capt),
      .stored_i      (stored),
      .stored_trig_i (stored_trig),
      .dropped_trig_i(dropped_trig),
      .ts_o          (ts),
      .trig_o        (trig_o),
      .state_o       (cap_state),
      .arm_start_o   (arm_start),
      .ts_clear_o    (ts_clear),
      .glb_cfg_o     (glb_cfg),
      .store_o       (store),
      .pretrig_o     (pretrig),
      .drain_o       (drain),
      .flush_o       (flush),
      .busy_o        (busy_o),
      .capture_o     (capture),
      .fire_o        (fire),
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
      .start_i          (arm_start),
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
    else $fatal(1, "odeon_trig: illegal parameter set");
  end

  // Cross-unit invariants: the writer only reads what the buffer holds for
  // it, and only a restart while idle clears the buffer.
  `OT_ASSERT(a_rd_only_avail, rd_en |-> (avail != '0))
  `OT_ASSERT(a_arm_while_idle, arm_start |-> wr_idle)
  `OT_ASSERT(a_no_drain_pretrig, drain |-> !pretrig)
  `OT_ASSERT(a_busy_while_bursts, !wr_idle |-> busy_o)
  // Capture end across units: nothing is written into the buffer once the
  // capture is done; the capture-only controls stay in their states.
  `OT_ASSERT(a_nothing_stored_when_done, done_o |-> !stored)
  `OT_ASSERT(a_flush_capt_only_flush, !flush_capt || flush)
`endif

endmodule
