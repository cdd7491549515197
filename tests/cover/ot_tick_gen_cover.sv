// Test-plan cover points of the tick generator, observed on its own signals;
// bound into every ot_tick_gen of a coverage build.
module ot_tick_gen_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_o
);

  cp_tick_consecutive :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_o ##1 tick_o);

endmodule

bind ot_tick_gen ot_tick_gen_cover u_cover (.*);
