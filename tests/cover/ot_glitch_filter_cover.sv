// Test-plan cover points of the glitch filter, observed on its own signals;
// bound into every ot_glitch_filter of a coverage build.
module ot_glitch_filter_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       tick_i,
    input logic       line_i,
    input logic [1:0] cnt_q,
    input logic       line_q
);

  // Two net samples against a saturated count leave it one step from the
  // other end; a third flips the output.
  logic two_away;
  logic flip;
  logic flipped_q;  // the output flipped on the previous tick

  assign two_away = (line_q && cnt_q == 2'd1) || (!line_q && cnt_q == 2'd2);
  assign flip = tick_i && two_away && (line_i != line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q <= 1'b0;
    end else if (tick_i) begin
      flipped_q <= flip;
    end
  end

  // After two samples the line is back: the output stays.
  cp_filter_two_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && two_away && (line_i == line_q));
  // The output flipped on the third sample and the line is back after it.
  cp_filter_three_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && flipped_q && (line_i != line_q));

endmodule

bind ot_glitch_filter ot_glitch_filter_cover u_cover (.*);
