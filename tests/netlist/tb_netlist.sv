// Harness for the synthesized odeon_trig netlist in Icarus, with the port
// names of tests/top/tb_odeon_trig.sv so that top_bench.py drives it as is.
// The netlist's ports are flat vectors (bit order of ot_pkg's structs), and
// Icarus cannot read ot_pkg, so the fields are sliced here by position.
module tb_netlist (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         line0_i,
    input  logic         line1_i,
    input  logic         line2_i,
    input  logic         line3_i,
    input  logic         glitch0_i,
    input  logic         glitch1_i,
    input  logic         glitch2_i,
    input  logic         glitch3_i,
    output logic [  3:0] rx_o,
    input  logic [638:0] cfg_i,
    input  logic         cfg_apply_i,
    input  logic         arm_i,
    output logic         trig_o,
    output logic [ 31:0] wr_ptr_o,
    output logic         ovf_o,
    output logic         bus_err_o,
    output logic         busy_o,
    output logic         wrap_o,
    output logic         done_o,
    output logic [ 31:0] trig_addr_o,
    output logic         trig_addr_valid_o,
    output logic [ 15:0] axi_violations_o,
    output logic [ 15:0] aw_count_o,
    output logic [ 15:0] b_count_o,
    output logic [  3:0] m_axi_awid,
    output logic [ 31:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [ 63:0] m_axi_wdata,
    output logic [  7:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready
);

  // the netlist's default parameters
  localparam int unsigned BurstLen = 16;
  localparam int unsigned MaxOutstanding = 2;

  logic [132:0] axi_req;  // {aw, aw_valid, w, w_valid, b_ready}
  logic [  8:0] axi_rsp;  // {aw_ready, w_ready, b_id, b_resp, b_valid}
  logic [  3:0] rx_q;

  // As in the RTL harness: rx_i changes half a cycle before its sampling edge.
  always @(negedge clk_i) begin
    rx_q <= {line3_i ^ glitch3_i, line2_i ^ glitch2_i, line1_i ^ glitch1_i, line0_i ^ glitch0_i};
  end
  assign rx_o = rx_q;

  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock,
          m_axi_awcache, m_axi_awprot, m_axi_awvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast,
          m_axi_wvalid, m_axi_bready} = axi_req;
  assign axi_rsp = {m_axi_awready, m_axi_wready, m_axi_bid, m_axi_bresp, m_axi_bvalid};

  odeon_trig u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rx_i             (rx_q),
      .cfg_i            (cfg_i),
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

  // Icarus starts from X and reset: checked from time 0 on.
  axi_write_checker #(
      .BURST_LEN      (BurstLen),
      .MAX_OUTSTANDING(MaxOutstanding),
      .SKIP_TIME_ZERO (1'b0)
  ) u_axi_check (
      .*,
      .aw_last_addr_o(),
      .aw_last_len_o ()
  );

endmodule
