// Unit harness for ot_axi_writer: the AXI request and response structs are
// flattened to the signal names cocotbext-axi finds under the m_axi_ prefix;
// the buffer side stays as plain ports driven by the Python buffer model.
// The flattening comes in through rtl/, the include directory of the build.
`include "axi_write_flatten.sv"

module tb_axi_writer #(
    parameter int unsigned       BURST_LEN       = 16,
    parameter int unsigned       MAX_OUTSTANDING = 2,
    parameter int unsigned       PTR_W           = 7,
    parameter logic        [3:0] AW_ID           = 4'd0,
    parameter logic        [3:0] AW_CACHE        = 4'b0011,
    parameter logic        [2:0] AW_PROT         = 3'b000
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [     31:0] ring_base_i,
    input  logic [     31:0] ring_size_i,
    input  logic [     15:0] flush_timeout_i,
    input  logic             drain_i,
    input  logic             flush_i,
    input  logic [PTR_W-1:0] avail_i,
    input  logic [     63:0] rd_data_i,
    input  logic             trig_lost_i,
    output logic             rd_en_o,
    output logic             commit_o,
    output logic [PTR_W-1:0] commit_len_o,
    output logic [     31:0] wr_ptr_o,
    output logic             bus_err_o,
    output logic             wrap_o,
    output logic             idle_o,
    output logic [     31:0] trig_addr_o,
    output logic             trig_addr_valid_o,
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

  axi_write_flatten u_axi_flat (
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp),
      .*
  );

  ot_axi_writer #(
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .PTR_W          (PTR_W),
      .AW_ID          (AW_ID),
      .AW_CACHE       (AW_CACHE),
      .AW_PROT        (AW_PROT),
      .axi_req_t      (ot_pkg::axi_req_t),
      .axi_rsp_t      (ot_pkg::axi_rsp_t)
  ) u_writer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .ring_base_i      (ring_base_i),
      .ring_size_i      (ring_size_i),
      .flush_timeout_i  (flush_timeout_i),
      .drain_i          (drain_i),
      .flush_i          (flush_i),
      .avail_i          (avail_i),
      .rd_data_i        (rd_data_i),
      .axi_rsp_i        (axi_rsp),
      .trig_lost_i      (trig_lost_i),
      .rd_en_o          (rd_en_o),
      .commit_o         (commit_o),
      .commit_len_o     (commit_len_o),
      .axi_req_o        (axi_req),
      .wr_ptr_o         (wr_ptr_o),
      .bus_err_o        (bus_err_o),
      .wrap_o           (wrap_o),
      .idle_o           (idle_o),
      .trig_addr_o      (trig_addr_o),
      .trig_addr_valid_o(trig_addr_valid_o)
  );

endmodule
