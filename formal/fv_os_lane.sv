// Formal wrapper for os_lane: against a reference of the bits received since
// the last clear, the word holds exactly those bits at their positions and
// zeros elsewhere, and each element's match is the masked compare of the
// bits received so far with that element's pattern word.

module fv_os_lane
  import os_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           line_i,
    input logic [PatWords-1:0][WordW-1:0] pat_i,
    input logic [PatWords-1:0][WordW-1:0] mask_i,
    input logic                           bit_i,
    input logic [    IdxW-1:0]            idx_i,
    input logic                           clr_i
);

  logic [   WordW-1:0] data_o;
  logic [PatWords-1:0] match_o;

  os_lane dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (line_i),
      .pat_i  (pat_i),
      .mask_i (mask_i),
      .bit_i  (bit_i),
      .idx_i  (idx_i),
      .clr_i  (clr_i),
      .data_o (data_o),
      .match_o(match_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ reference
  // The positions received since the last clear and their values.
  logic [WordW-1:0] ref_set_q;
  logic [WordW-1:0] ref_val_q;
  logic [WordW-1:0] bit_pos;
  logic [WordW-1:0] set_now;
  logic [WordW-1:0] val_now;

  assign bit_pos = bit_i ? (WordW'(1) << idx_i) : '0;
  assign set_now = ref_set_q | bit_pos;
  assign val_now = (ref_val_q & ~bit_pos) | (line_i ? bit_pos : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_set_q <= '0;
      ref_val_q <= '0;
    end else if (clr_i) begin
      ref_set_q <= '0;
      ref_val_q <= '0;
    end else begin
      ref_set_q <= set_now;
      ref_val_q <= val_now;
    end
  end

  // Whether the pattern words or masks moved within the current word (a
  // change in the cycle after a clear or reset starts a word under the new
  // settings): the active settings change only with a clear, so the matches
  // are exact only while they have not.
  logic [PatWords-1:0][WordW-1:0] pat_last_q;
  logic [PatWords-1:0][WordW-1:0] mask_last_q;
  logic                           clr_last_q;
  logic                           pat_moved_q;
  logic                           pat_moved;

  assign pat_moved = pat_moved_q || (!clr_last_q && ((pat_i != pat_last_q) || (mask_i != mask_last_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pat_last_q  <= '0;
      mask_last_q <= '0;
      clr_last_q  <= 1'b1;
      pat_moved_q <= 1'b0;
    end else begin
      pat_last_q  <= pat_i;
      mask_last_q <= mask_i;
      clr_last_q  <= clr_i;
      pat_moved_q <= !clr_i && pat_moved;
    end
  end

  // ------------------------------------------------------------ environment
  // The decoder's obligation, proved on fv_os_decoder (p_idx_once): a bit
  // position is written at most once per word. The line, the bit strobe,
  // the index, the clear and the pattern words and masks are otherwise free.
  always_comb begin
    if (rst_ni && bit_i) begin
      assume (!ref_set_q[idx_i]);
    end
  end

  // ------------------------------------------------------------ properties
  // The word as assembled so far, this cycle's bit included: the bits
  // received at their positions, every other bit 0.
  p_data_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (data_o == (val_now & set_now)));
  // Each element's running match, while the pattern words and masks have
  // held since the word began: every received bit agrees with the element's
  // pattern bit wherever its mask is set.
  logic [PatWords-1:0] match_exp;
  always_comb begin
    for (int elem = 0; elem < PatWords; elem++) begin
      match_exp[elem] = ((val_now ^ pat_i[elem]) & mask_i[elem] & set_now) == '0;
    end
  end
  p_match_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pat_moved || (match_o == match_exp)));

  // ------------------------------------------------------------ lemmas
  // The induction's invariants: the held word and running matches are the
  // reference's, the matches taken against last cycle's pattern words while
  // they have held since the word began.
  h_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (dut.data_q == (ref_val_q & ref_set_q)));
  logic [PatWords-1:0] run_exp;
  always_comb begin
    for (int elem = 0; elem < PatWords; elem++) begin
      run_exp[elem] = ((ref_val_q ^ pat_last_q[elem]) & mask_last_q[elem] & ref_set_q) == '0;
    end
  end
  h_run_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pat_moved_q || (dut.run_q == run_exp)));

  // ------------------------------------------------------------ reachability
  // A four-bit word matching element 0 under a partial mask while failing
  // element 1, and a bit that breaks a match.
  c_word_matches :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((set_now == 16'h000f) && match_o[0] &&
      !match_o[1] && (mask_i[0][3:0] == 4'b1011) && !pat_moved));
  c_match_falls :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (bit_i && dut.run_q[2] && !match_o[2] && (
      ref_set_q != '0)));

endmodule
