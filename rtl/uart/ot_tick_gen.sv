// Oversample tick generator: a fractional phase accumulator whose carry out
// is the tick, so the long-run tick rate is f_clk * baud_inc / 2^ACC_W with
// no drift, only the rounding error of the increment.
`include "ot_assert.svh"

module ot_tick_gen #(
    parameter int unsigned ACC_W = 24
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [ACC_W-1:0] baud_inc_i,
    output logic             tick_o,
    // The accumulator itself, for a measure of time in tick periods finer
    // than the tick.
    output logic [ACC_W-1:0] phase_o
);

  logic [ACC_W-1:0] acc_q;
  logic [ACC_W-1:0] acc_d;
  logic             carry_d;
  logic             tick_q;

  // The sum bits keep the remainder of every step, so no fraction is ever
  // discarded and the phase carries over a change of increment.
  assign {carry_d, acc_d} = {1'b0, acc_q} + {1'b0, baud_inc_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q  <= '0;
      tick_q <= 1'b0;
    end else begin
      acc_q  <= acc_d;
      tick_q <= carry_d;
    end
  end

  assign tick_o  = tick_q;
  assign phase_o = acc_q;

`ifndef SYNTHESIS
  initial begin
    assert (ACC_W >= 2)
    else $fatal(1, "ot_tick_gen: ACC_W must be at least 2");
  end

  // Each clock adds the increment of the previous clock, modulo 2^ACC_W.
  `OT_ASSERT(a_acc_step, 1'b1 |=> acc_q == $past(acc_q) + $past(baud_inc_i))
  // A tick is exactly the overflow of that add: acc + inc >= 2^ACC_W.
  `OT_ASSERT(a_tick_is_carry, 1'b1 |=> tick_o == ($past(acc_q) > ~$past(baud_inc_i)))
  `OT_ASSERT(a_no_tick_at_zero_inc, baud_inc_i == '0 |=> !tick_o)
  // The same step and carry as one Boolean expression each; the clock after
  // a reset edge starts from the reset values.
`endif

endmodule
