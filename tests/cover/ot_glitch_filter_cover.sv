// Test-plan cover points of the glitch filter, observed on its own signals;
// bound into every ot_glitch_filter of a coverage build.
module ot_glitch_filter_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       tick_i,
    input logic       line_i,
    input logic       set_i,
    input logic [1:0] cnt_q,
    input logic       line_q,
    input logic       line_d,
    input logic       flip_wait_q
);

  // Two net samples against a saturated count leave it one step from the
  // other end; a third, with one clock sample more, flips the output. A set
  // (spec 4.2) decides none of these.
  logic two_away;
  logic flipped_q;  // the output flipped since the last tick

  assign two_away = (line_q && cnt_q == 2'd1) || (!line_q && cnt_q == 2'd2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q <= 1'b0;
    end else if ((line_d != line_q) && !set_i) begin
      flipped_q <= 1'b1;
    end else if (tick_i || set_i) begin
      flipped_q <= 1'b0;
    end
  end

  // After two samples the line is back: the output stays.
  cp_filter_two_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && !set_i && !flip_wait_q && two_away
      && (line_i == line_q));
  // The output flipped on the third sample and the line is back at the next
  // tick.
  cp_filter_three_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && !set_i && flipped_q && (line_i !=
      line_q));
  // The flip of the last tick waited for this clock sample, which holds the
  // new level: it completes.
  cp_filter_flip_wait_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flip_wait_q && !set_i && (line_i != line_q));
  // The flip waited and the line is back: a pulse of exactly three tick
  // samples, abandoned.
  cp_filter_flip_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flip_wait_q && !set_i && (line_i == line_q));

endmodule

bind ot_glitch_filter ot_glitch_filter_cover u_cover (.*);
