// Low-run measure for the 8x receiver: whether the present low run of the
// synchronized line has lasted two tick periods, which no pulse under two
// ticks does. It reads the tick generator's phase instead of counting
// clocks, so it is exact at every increment and needs no clock counter.
`include "ot_assert.svh"

module ot_low_run #(
    parameter int unsigned ACC_W = 24
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             tick_i,
    input  logic [ACC_W-1:0] phase_i,
    input  logic             line_i,
    output logic             long_o
);

  // Ticks since the run's first clock, saturating where the run is long
  // whatever the phase.
  localparam int unsigned TicksW = 2;
  localparam logic [TicksW-1:0] TicksLong = TicksW'(3);
  // With two ticks the run is long once the phase is back where it began:
  // (n - n0) * inc = ticks * 2^ACC_W + phase(n) - phase(n0).
  localparam logic [TicksW-1:0] TicksPhase = TicksW'(2);

  logic              line_prev_q;  // line_i one cycle earlier
  logic [ ACC_W-1:0] run_phase_q;  // the phase in the run's first cycle
  logic [TicksW-1:0] run_ticks_q;  // ticks after that cycle, before this one
  logic [TicksW-1:0] run_ticks;  // ticks after the run's first cycle, to this one
  logic              run_first;  // this cycle begins a low run
  logic              run_on;  // this cycle continues one

  assign run_first = !line_i && line_prev_q;
  assign run_on = !line_i && !line_prev_q;
  assign run_ticks = (tick_i && (run_ticks_q != TicksLong)) ? run_ticks_q + TicksW'(1) :
                                                              run_ticks_q;

  assign long_o = run_on && ((run_ticks == TicksLong) ||
                             ((run_ticks == TicksPhase) && (phase_i >= run_phase_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_prev_q <= 1'b1;
      run_phase_q <= '0;
      run_ticks_q <= '0;
    end else begin
      line_prev_q <= line_i;
      if (run_first) begin
        run_phase_q <= phase_i;
        run_ticks_q <= '0;
      end else if (run_on) begin
        run_ticks_q <= run_ticks;
      end
    end
  end

`ifndef SYNTHESIS
  // Only a low run is measured, and never in its first cycle.
  `OT_ASSERT(a_long_low, long_o |-> !line_i && !line_prev_q)
  // Once long, the run stays long while the line stays low: the tick count
  // only grows, and the phase passes its start again only with a third tick.
  `OT_ASSERT(a_long_holds, long_o |=> line_i || long_o)
  `OT_ASSERT(a_ticks_saturate, run_ticks_q == TicksLong && run_on |=> run_ticks_q == TicksLong)
  `OT_ASSERT(a_ticks_clear, run_first |=> run_ticks_q == '0)
  // The neighbour's obligation while a run is measured: a tick is the
  // accumulator's carry, so the phase falls exactly in a cycle with a tick.
  logic [ACC_W-1:0] sva_phase_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_phase_prev_q <= '0;
    end else begin
      sva_phase_prev_q <= phase_i;
    end
  end
  `OT_ASSERT(a_tick_is_carry, run_on |-> tick_i == (phase_i < sva_phase_prev_q))
  // The measure against its definition: the phase's steps summed over the
  // run's cycles after its first are the clocks times the increment, and
  // long_o is 1 exactly when that sum reaches two tick periods.
  localparam logic [ACC_W+1:0] SvaTwoTicks = (ACC_W + 2)'(2) << ACC_W;
  logic [ACC_W+1:0] sva_run_sum_q;
  logic [ACC_W+1:0] sva_run_sum;
  logic [ACC_W-1:0] sva_step;
  assign sva_step = phase_i - sva_phase_prev_q;
  assign sva_run_sum = (sva_run_sum_q + (ACC_W + 2)'(sva_step) >= SvaTwoTicks) ? SvaTwoTicks :
                       sva_run_sum_q + (ACC_W + 2)'(sva_step);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_run_sum_q <= '0;
    end else if (run_first) begin
      sva_run_sum_q <= '0;
    end else if (run_on) begin
      sva_run_sum_q <= sva_run_sum;
    end
  end
  `OT_ASSERT(a_long_exact, run_on |-> long_o == (sva_run_sum == SvaTwoTicks))
`endif

endmodule
