// Test-plan cover points of the 8x low-run measure, observed on its own
// signals; bound into every ot_low_run of a coverage build.
module ot_low_run_cover #(
    parameter int unsigned ACC_W = 24
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ACC_W-1:0] phase_i,
    input logic             line_i,
    input logic             long_o,
    input logic             line_prev_q,
    input logic [ACC_W-1:0] run_phase_q,
    input logic [      1:0] run_ticks
);

  // K, the ticks after the run's first cycle (spec 4.6): with two the phase
  // compare decides, three is long whatever the phase.
  localparam logic [1:0] TicksPhase = 2'd2;
  localparam logic [1:0] TicksLong = 2'd3;

  logic long_q;  // long_o in the last cycle
  logic long_on;  // long_o of this cycle, were the run to go on through it

  // run_ticks is the unit's K of this cycle whatever the line does.
  assign long_on = (run_ticks == TicksLong) || ((run_ticks == TicksPhase) && (phase_i >= run_phase_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= 1'b0;
    end else begin
      long_q <= long_o;
    end
  end

  // Long through the phase compare (with K 2 it can only have become long
  // there), first long on a third tick (the phase still short of its start
  // with two), and a run that ends in the cycle it would have become long.
  if (1) begin : g_phase
    cp_low_run_long :
    cover property (@(posedge clk_i) disable iff (!rst_ni) long_o && run_ticks == TicksPhase);
  end
  if (1) begin : g_third_tick
    cp_low_run_long :
    cover property (@(posedge clk_i) disable iff (!rst_ni) long_o && !long_q
                    && run_ticks == TicksLong);
  end
  if (1) begin : g_one_short
    cp_low_run_long :
    cover property (@(posedge clk_i) disable iff (!rst_ni) line_i && !line_prev_q && !long_q
                    && long_on);
  end

endmodule

bind ot_low_run ot_low_run_cover #(.ACC_W(ACC_W)) u_cover (.*);
