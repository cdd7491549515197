// Unit harness for ot_capture_path: the global configuration as one flat
// vector, AXI flattened to cocotbext-axi names (m_axi_ prefix), an AXI4
// protocol checker, and the buffer's, controller's and writer's outputs
// between the three units brought out for the model comparison.
`include "axi_write_flatten.sv"
`include "axi_write_checker.sv"

module tb_capture_path #(
    parameter int unsigned N_HIT           = 2,
    parameter int unsigned PRE_DEPTH       = 32,
    parameter int unsigned ITEM_MAX        = 1,
    parameter int unsigned BURST_LEN       = 16,
    parameter int unsigned MAX_OUTSTANDING = 2,
    parameter int unsigned GlbW            = $bits(ot_pkg::glb_cfg_t),
    // wide enough for the buffer counts at any DEPTH the capture path gives
    parameter int unsigned PtrW            = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             arm_i,
    input  logic [N_HIT-1:0] hit_i,
    input  logic [N_HIT-1:0] inflight_i,
    input  logic             push_i,
    input  logic [     63:0] push_rec_i,
    input  logic [      2:0] push_len_i,
    input  logic             push_capt_i,
    input  logic [ GlbW-1:0] glb_cfg_i,
    output logic [     39:0] ts_o,
    output logic             ts_clear_o,
    output logic             arm_start_o,
    output logic             capture_o,
    output logic             fire_o,
    output logic             trig_o,
    output logic [     31:0] wr_ptr_o,
    output logic             ovf_o,
    output logic             bus_err_o,
    output logic             busy_o,
    output logic             wrap_o,
    output logic             done_o,
    output logic [     31:0] trig_addr_o,
    output logic             trig_addr_valid_o,
    output logic [     15:0] axi_violations_o,
    output logic [     15:0] aw_count_o,
    output logic [     15:0] b_count_o,
    output logic [     31:0] aw_last_addr_o,
    output logic [      7:0] aw_last_len_o,
    // between the units: the controller's outputs to the buffer and writer
    output logic [      2:0] obs_state_o,
    output logic             obs_store_o,
    output logic             obs_pretrig_o,
    output logic             obs_flush_capt_o,
    output logic             obs_drain_o,
    output logic             obs_flush_o,
    output logic             obs_trig_lost_o,
    // the buffer's outputs
    output logic [ PtrW-1:0] obs_avail_o,
    output logic [ PtrW-1:0] obs_held_o,
    output logic             obs_empty_o,
    output logic             obs_stored_o,
    output logic             obs_stored_trig_o,
    output logic             obs_dropped_trig_o,
    output logic [     63:0] obs_rd_data_o,
    // the writer's outputs, which follow the memory's pace
    output logic             obs_rd_en_o,
    output logic             obs_commit_o,
    output logic [ PtrW-1:0] obs_commit_len_o,
    output logic             obs_wr_idle_o,
    output logic             obs_wr_bus_err_o,
    // AXI4 write channels, master side
    output logic [      3:0] m_axi_awid,
    output logic [     31:0] m_axi_awaddr,
    output logic [      7:0] m_axi_awlen,
    output logic [      2:0] m_axi_awsize,
    output logic [      1:0] m_axi_awburst,
    output logic             m_axi_awlock,
    output logic [      3:0] m_axi_awcache,
    output logic [      2:0] m_axi_awprot,
    output logic             m_axi_awvalid,
    input  logic             m_axi_awready,
    output logic [     63:0] m_axi_wdata,
    output logic [      7:0] m_axi_wstrb,
    output logic             m_axi_wlast,
    output logic             m_axi_wvalid,
    input  logic             m_axi_wready,
    input  logic [      3:0] m_axi_bid,
    input  logic [      1:0] m_axi_bresp,
    input  logic             m_axi_bvalid,
    output logic             m_axi_bready
);

  ot_pkg::axi_req_t axi_req;
  ot_pkg::axi_rsp_t axi_rsp;
  ot_pkg::glb_cfg_t glb_cfg;
  ot_pkg::rec_t     push_rec;

  assign glb_cfg  = glb_cfg_i;
  assign push_rec = push_rec_i;

  axi_write_flatten u_axi_flat (
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .*
  );

  ot_capture_path #(
      .N_HIT          (N_HIT),
      .PRE_DEPTH      (PRE_DEPTH),
      .ITEM_MAX       (ITEM_MAX),
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .axi_req_t      (ot_pkg::axi_req_t),
      .axi_rsp_t      (ot_pkg::axi_rsp_t)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .arm_i            (arm_i),
      .hit_i            (hit_i),
      .inflight_i       (inflight_i),
      .push_i           (push_i),
      .push_rec_i       (push_rec),
      .push_len_i       (push_len_i),
      .push_capt_i      (push_capt_i),
      .glb_cfg_i        (glb_cfg),
      .ts_o             (ts_o),
      .ts_clear_o       (ts_clear_o),
      .arm_start_o      (arm_start_o),
      .capture_o        (capture_o),
      .fire_o           (fire_o),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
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

  // The units' ports of spec section 12, taken at the instances so that the
  // wiring inside the capture path is checked as well.
  assign obs_state_o        = 3'(u_dut.u_capture_ctrl.state_o);
  assign obs_store_o        = u_dut.u_capture_ctrl.store_o;
  assign obs_pretrig_o      = u_dut.u_capture_ctrl.pretrig_o;
  assign obs_flush_capt_o   = u_dut.u_capture_ctrl.flush_capt_o;
  assign obs_drain_o        = u_dut.u_capture_ctrl.drain_o;
  assign obs_flush_o        = u_dut.u_capture_ctrl.flush_o;
  assign obs_trig_lost_o    = u_dut.u_capture_ctrl.trig_lost_o;
  assign obs_avail_o        = PtrW'(u_dut.u_rec_ring.avail_o);
  assign obs_held_o         = PtrW'(u_dut.u_rec_ring.held_o);
  assign obs_empty_o        = u_dut.u_rec_ring.empty_o;
  assign obs_stored_o       = u_dut.u_rec_ring.stored_o;
  assign obs_stored_trig_o  = u_dut.u_rec_ring.stored_trig_o;
  assign obs_dropped_trig_o = u_dut.u_rec_ring.dropped_trig_o;
  assign obs_rd_data_o      = u_dut.u_rec_ring.rd_data_o;
  assign obs_rd_en_o        = u_dut.u_axi_writer.rd_en_o;
  assign obs_commit_o       = u_dut.u_axi_writer.commit_o;
  assign obs_commit_len_o   = PtrW'(u_dut.u_axi_writer.commit_len_o);
  assign obs_wr_idle_o      = u_dut.u_axi_writer.idle_o;
  assign obs_wr_bus_err_o   = u_dut.u_axi_writer.bus_err_o;

  axi_write_checker #(
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING)
  ) u_axi_check (
      .*
  );

endmodule
