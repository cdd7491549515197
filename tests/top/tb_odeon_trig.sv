// Top-level harness for odeon_trig at any legal parameter set, N_CH 1..8:
// builds the N_CH-channel cfg_t, flattens AXI to cocotbext-axi names (m_axi_
// prefix), retimes the test lines to falling clock edges so every rx_i change
// has one well-defined first sampling edge, counts AXI4 violations and exposes
// the controller's wr_idle/ring_empty inputs and the writer's commits, which
// depend on memory timing.
// The shared pieces come in through rtl/, the include directory of every
// odeon_trig build, so a test's BUILD sources need not list them.
`include "axi_write_flatten.sv"
`include "axi_write_checker.sv"

module tb_odeon_trig #(
    parameter int unsigned N_CH = 4,
    parameter int unsigned OVERSAMPLE = 16,
    parameter int unsigned ACC_W = 24,
    parameter int unsigned PRE_DEPTH = 32,
    parameter int unsigned BURST_LEN = 16,
    parameter int unsigned MAX_OUTSTANDING = 2,
    parameter logic [3:0] AW_ID = 4'd0,
    parameter logic [3:0] AW_CACHE = 4'b0011,
    parameter logic [2:0] AW_PROT = 3'b000,
    parameter int unsigned CfgW = N_CH * $bits(ot_uart_pkg::ch_cfg_t) + $bits(ot_pkg::glb_cfg_t)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    // eight UART sources and glitch injectors; channels N_CH and up are unused
    input  logic            line0_i,
    input  logic            line1_i,
    input  logic            line2_i,
    input  logic            line3_i,
    input  logic            line4_i,
    input  logic            line5_i,
    input  logic            line6_i,
    input  logic            line7_i,
    input  logic            glitch0_i,
    input  logic            glitch1_i,
    input  logic            glitch2_i,
    input  logic            glitch3_i,
    input  logic            glitch4_i,
    input  logic            glitch5_i,
    input  logic            glitch6_i,
    input  logic            glitch7_i,
    output logic [     7:0] rx_o,
    input  logic [CfgW-1:0] cfg_i,
    input  logic            cfg_apply_i,
    input  logic            arm_i,
    // testbench only: high around a deposit into the controller's time base
    input  logic            ts_deposit_i,
    output logic            trig_o,
    output logic [    31:0] wr_ptr_o,
    output logic            ovf_o,
    output logic            bus_err_o,
    output logic            busy_o,
    output logic            wrap_o,
    output logic            done_o,
    output logic [    31:0] trig_addr_o,
    output logic            trig_addr_valid_o,
    output logic [    15:0] axi_violations_o,
    output logic [    15:0] aw_count_o,
    output logic [    15:0] b_count_o,
    output logic [    31:0] aw_last_addr_o,
    output logic [     7:0] aw_last_len_o,
    output logic            obs_wr_idle_o,
    output logic            obs_ring_empty_o,
    output logic            obs_commit_o,
    output logic [     7:0] obs_commit_len_o,
    // AXI4 write channels, master side
    output logic [     3:0] m_axi_awid,
    output logic [    31:0] m_axi_awaddr,
    output logic [     7:0] m_axi_awlen,
    output logic [     2:0] m_axi_awsize,
    output logic [     1:0] m_axi_awburst,
    output logic            m_axi_awlock,
    output logic [     3:0] m_axi_awcache,
    output logic [     2:0] m_axi_awprot,
    output logic            m_axi_awvalid,
    input  logic            m_axi_awready,
    output logic [    63:0] m_axi_wdata,
    output logic [     7:0] m_axi_wstrb,
    output logic            m_axi_wlast,
    output logic            m_axi_wvalid,
    input  logic            m_axi_wready,
    input  logic [     3:0] m_axi_bid,
    input  logic [     1:0] m_axi_bresp,
    input  logic            m_axi_bvalid,
    output logic            m_axi_bready
);

  typedef struct packed {
    ot_uart_pkg::ch_cfg_t [N_CH-1:0] ch;
    ot_pkg::glb_cfg_t                glb;
  } nch_cfg_t;

  nch_cfg_t               cfg;
  ot_pkg::axi_req_t       axi_req;
  ot_pkg::axi_rsp_t       axi_rsp;
  logic             [7:0] lines;
  logic             [7:0] rx_q;

  assign cfg = cfg_i;
  assign lines = {
    line7_i ^ glitch7_i,
    line6_i ^ glitch6_i,
    line5_i ^ glitch5_i,
    line4_i ^ glitch4_i,
    line3_i ^ glitch3_i,
    line2_i ^ glitch2_i,
    line1_i ^ glitch1_i,
    line0_i ^ glitch0_i
  };

  // Changes land half a cycle before the sampling edge: no race with clk_i.
  always_ff @(negedge clk_i) begin
    rx_q <= lines;
  end
  assign rx_o = rx_q;

  axi_write_flatten u_axi_flat (
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .*
  );

  odeon_trig #(
      .N_CH           (N_CH),
      .OVERSAMPLE     (OVERSAMPLE),
      .ACC_W          (ACC_W),
      .PRE_DEPTH      (PRE_DEPTH),
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .AW_ID          (AW_ID),
      .AW_CACHE       (AW_CACHE),
      .AW_PROT        (AW_PROT),
      .cfg_t          (nch_cfg_t),
      .axi_req_t      (ot_pkg::axi_req_t),
      .axi_rsp_t      (ot_pkg::axi_rsp_t)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rx_i             (rx_q[N_CH-1:0]),
      .cfg_i            (cfg),
      .cfg_apply_i      (cfg_apply_i),
      .arm_i            (arm_i),
      .trig_o           (trig_o),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .wr_ptr_o         (wr_ptr_o),
      .ovf_o            (ovf_o),
      .bus_err_o        (bus_err_o),
      .busy_o           (busy_o),
      .wrap_o           (wrap_o),
      .done_o           (done_o),
      .trig_addr_o      (trig_addr_o),
      .trig_addr_valid_o(trig_addr_valid_o)
  );

  // The controller's two inputs that follow the memory's pace (spec 7.2):
  // a test may feed them to the controller model instead of predicting them.
  assign obs_wr_idle_o    = u_dut.u_capture_path.wr_idle;
  assign obs_ring_empty_o = u_dut.u_capture_path.ring_empty;
  // The writer's commits free buffer entries at the memory's pace: a test that
  // predicts full-buffer drops feeds them to the buffer model.
  assign obs_commit_o     = u_dut.u_capture_path.commit;
  assign obs_commit_len_o = 8'(u_dut.u_capture_path.commit_len);

  // The timestamp-wrap test deposits the controller's counter: the counter's
  // own step assertion cannot hold across the deposit, so the controller's
  // assertions are off from the rising edge of ts_deposit_i to its falling edge.
  // The simulator (Verilator 5) ignores the scope argument of $assertoff and
  // $asserton: every assertion of the design is off in that window, not the
  // controller's alone, so the window is kept to the few cycles around the
  // deposit.
  always @(posedge ts_deposit_i) $assertoff(0, u_dut.u_capture_path.u_capture_ctrl);
  always @(negedge ts_deposit_i) $asserton(0, u_dut.u_capture_path.u_capture_ctrl);

  axi_write_checker #(
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .AW_ID          (AW_ID),
      .AW_CACHE       (AW_CACHE),
      .AW_PROT        (AW_PROT)
  ) u_axi_check (
      .*
  );

endmodule
