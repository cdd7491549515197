// One SPI data line: assembles the current word bit by bit at the index the
// decoder gives and keeps, per pattern element, whether every bit so far has
// matched under the mask, so a word's match is known in its last-bit cycle.
`include "ot_assert.svh"

module os_lane
  import os_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           line_i,
    input  logic [PatWords-1:0][WordW-1:0] pat_i,
    input  logic [PatWords-1:0][WordW-1:0] mask_i,
    input  logic                           bit_i,
    input  logic [    IdxW-1:0]            idx_i,
    input  logic                           clr_i,
    output logic [   WordW-1:0]            data_o,
    output logic [PatWords-1:0]            match_o
);

  logic [   WordW-1:0] data_q;
  logic [   WordW-1:0] data_d;
  logic [PatWords-1:0] run_q;
  logic [PatWords-1:0] run_d;
  logic [PatWords-1:0] bit_ok;
  logic [   WordW-1:0] bit_set;

  // The index only ever addresses bits below the word width, so bits at and
  // above it are neither set nor compared.
  always_comb begin
    for (int elem = 0; elem < PatWords; elem++) begin
      bit_ok[elem] = !mask_i[elem][idx_i] || (line_i == pat_i[elem][idx_i]);
    end
  end

  assign bit_set = WordW'(line_i) << idx_i;
  assign data_o  = bit_i ? (data_q | bit_set) : data_q;
  assign match_o = bit_i ? (run_q & bit_ok) : run_q;

  always_comb begin
    data_d = data_q;
    run_d  = run_q;
    if (clr_i) begin
      data_d = '0;
      run_d  = '1;
    end else if (bit_i) begin
      data_d = data_o;
      run_d  = match_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q <= '0;
      run_q  <= '1;
    end else begin
      data_q <= data_d;
      run_q  <= run_d;
    end
  end

`ifndef SYNTHESIS
  // Each bit position is written once per word: it is still clear when its
  // bit arrives.
  `OT_ASSERT(a_bit_position_clear, bit_i |-> !data_q[idx_i])
  `OT_ASSERT(a_match_only_falls, !clr_i |=> ((run_q & ~$past(run_q)) == '0))

  // The word as assembled so far, this cycle's bit included, is exactly the
  // bits received since the last clear at their positions, every other bit
  // 0; and, while the pattern words and masks have held since the word
  // began, each element's match is the masked compare of those bits with
  // the element's pattern word.
  logic [   WordW-1:0] sva_set_q;
  logic [   WordW-1:0] sva_val_q;
  logic [   WordW-1:0] sva_bit_pos;
  logic [   WordW-1:0] sva_set;
  logic [   WordW-1:0] sva_val;
  logic [PatWords-1:0] sva_match_exp;
  logic [PatWords-1:0][WordW-1:0] sva_pat_q;
  logic [PatWords-1:0][WordW-1:0] sva_mask_q;
  logic sva_clr_q;
  logic sva_pat_moved_q;
  logic sva_pat_moved;
  assign sva_bit_pos = bit_i ? (WordW'(1) << idx_i) : '0;
  assign sva_set = sva_set_q | sva_bit_pos;
  assign sva_val = (sva_val_q & ~sva_bit_pos) | (line_i ? sva_bit_pos : '0);
  // A change in the cycle after a clear or reset starts the word under it.
  assign sva_pat_moved = sva_pat_moved_q || (!sva_clr_q && ((pat_i != sva_pat_q) || (mask_i
      != sva_mask_q)));
  always_comb begin
    for (int elem = 0; elem < PatWords; elem++) begin
      sva_match_exp[elem] = ((sva_val ^ pat_i[elem]) & mask_i[elem] & sva_set) == '0;
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_set_q       <= '0;
      sva_val_q       <= '0;
      sva_pat_q       <= '0;
      sva_mask_q      <= '0;
      sva_clr_q       <= 1'b1;
      sva_pat_moved_q <= 1'b0;
    end else begin
      sva_set_q       <= clr_i ? '0 : sva_set;
      sva_val_q       <= clr_i ? '0 : sva_val;
      sva_pat_q       <= pat_i;
      sva_mask_q      <= mask_i;
      sva_clr_q       <= clr_i;
      sva_pat_moved_q <= !clr_i && sva_pat_moved;
    end
  end
  `OT_ASSERT(a_data_exact, data_o == (sva_val & sva_set))
  `OT_ASSERT(a_match_exact, !sva_pat_moved |-> (match_o == sva_match_exp))
`endif

endmodule
