// Test-plan cover points of the AXI4 writer, observed on its own signals;
// bound into every ot_axi_writer of a coverage build.
module ot_axi_writer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic cut_ring,  // a full-limit burst shorter than BURST_LEN ends at the ring end
    input logic cut_page,  // ... ends at a 4 KB boundary
    input logic two_out,
    input logic slverr,
    input logic decerr,
    input logic out_any
);

  cp_axi_split_ring_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_ring);
  cp_axi_split_4k :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_page);
  cp_axi_two_outstanding :
  cover property (@(posedge clk_i) disable iff (!rst_ni) two_out);
  if (1) begin : g_slverr
    cp_axi_err_halt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) slverr);
  end
  if (1) begin : g_decerr
    cp_axi_err_halt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) decerr);
  end
  if (1) begin : g_in_burst
    cp_reset_in_operation :
    cover property (@(negedge rst_ni) $time > 0 && out_any);
  end

endmodule

bind ot_axi_writer ot_axi_writer_cover u_cover (
    .*,
    .cut_ring(issue && full_ok && 32'(issue_len) < BURST_LEN
              && 32'(limit_src_ring) == 32'(issue_len)),
    .cut_page(issue && full_ok && 32'(issue_len) < BURST_LEN && 32'(page_left) == 32'(issue_len)),
    .two_out(32'(out_cnt_q) >= 2),
    .slverr(b_err && axi_rsp_i.b_resp == ot_pkg::AxiRespSlverr),
    .decerr(b_err && axi_rsp_i.b_resp == ot_pkg::AxiRespDecerr),
    .out_any(out_cnt_q != '0)
);
