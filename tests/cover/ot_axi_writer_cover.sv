// Test-plan cover points of the AXI4 writer, observed on its own signals;
// bound into every ot_axi_writer of a coverage build.
module ot_axi_writer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic w_fire,
    input logic w_trig_beat,
    input logic w_last_word,   // the next W beat goes to the ring's last word
    input logic w_first_word,  // ... to its first word
    input logic b_err,
    input logic trig_on,       // the next response is the trigger beat's burst's
    input logic trig_later,    // the trigger beat's burst awaits a later response
    input logic trig_found_q,
    input logic aw_fire,
    input logic aw_attr_set,   // AWID, AWCACHE and AWPROT all differ from their defaults
    input logic cut_ring,      // a full-limit burst shorter than BURST_LEN ends at the ring end
    input logic cut_page,      // ... ends at a 4 KB boundary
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

  logic w_wrapped_q;  // a W beat went to the ring's last word since the start

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wrapped_q <= 1'b0;
    end else if (start_i) begin
      w_wrapped_q <= 1'b0;
    end else if (w_fire && w_last_word) begin
      w_wrapped_q <= 1'b1;
    end
  end

  // The trigger record on the ring's last word, and on its first word after
  // a wrap.
  if (1) begin : g_last_word
    cp_trig_addr_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) w_trig_beat && w_last_word);
  end
  if (1) begin : g_first_word
    cp_trig_addr_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) w_trig_beat && w_first_word
                    && w_wrapped_q);
  end
  // An error response on the trigger beat's burst, and before it (an earlier
  // burst, or before the trigger beat is sent).
  if (1) begin : g_err_on
    cp_trig_addr_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni) b_err && trig_on);
  end
  if (1) begin : g_err_before
    cp_trig_addr_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni) b_err && (trig_later || !trig_found_q));
  end
  cp_axi_aw_attr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_fire && aw_attr_set);

endmodule

bind ot_axi_writer ot_axi_writer_cover u_cover (
    .*,
    .cut_ring(issue && full_ok && 32'(issue_len) < BURST_LEN
              && 32'(limit_src_ring) == 32'(issue_len)),
    .cut_page(issue && full_ok && 32'(issue_len) < BURST_LEN && 32'(page_left) == 32'(issue_len)),
    .two_out(32'(out_cnt_q) >= 2),
    .slverr(b_err && axi_rsp_i.b_resp == ot_pkg::AxiRespSlverr),
    .decerr(b_err && axi_rsp_i.b_resp == ot_pkg::AxiRespDecerr),
    .out_any(out_cnt_q != '0),
    .w_last_word(w_left_q == RingBeatsW'(1)),
    .w_first_word(w_left_q == size_beats),
    .trig_on(trig_wait_q == RespOne),
    .trig_later(trig_wait_q > RespOne),
    .aw_attr_set(AW_ID != ot_pkg::AwIdDefault && AW_CACHE != ot_pkg::AwCacheDefault
                 && AW_PROT != ot_pkg::AwProtDefault)
);
