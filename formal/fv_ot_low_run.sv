// Formal wrapper for ot_low_run with the tick generator that feeds it: under
// a free increment held constant after reset and a free line, long_o is 1
// exactly when the present low run has lasted (n - n0) clocks with
// (n - n0) * inc >= 2^(ACC_W+1), against a reference that counts the run's
// clocks and multiplies them out; once 1, it stays 1 while the line stays
// low (spec 4.6).

module fv_ot_low_run #(
    parameter int unsigned ACC_W = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [ACC_W-1:0] baud_inc_i,
    input logic             line_i
);

  // Two tick periods, in increment units: the product's threshold.
  localparam int unsigned TwoPeriods = 2 ** (ACC_W + 1);
  // The reference's sum is a phase (under 2^ACC_W) plus a product below the
  // threshold plus one increment (under 2^ACC_W): under 2^(ACC_W+2).
  localparam int unsigned SumW = ACC_W + 2;
  localparam logic [SumW-1:0] ProdLong = SumW'(TwoPeriods);
  // Tick counts of the unit's phase compare and of its saturation.
  localparam logic [1:0] TicksPhase = 2'd2;
  localparam logic [1:0] TicksLong = 2'd3;

  logic             tick;
  logic [ACC_W-1:0] phase;
  logic             long_o;

  ot_tick_gen #(
      .ACC_W(ACC_W)
  ) u_tick_gen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .baud_inc_i(baud_inc_i),
      .tick_o    (tick),
      .phase_o   (phase)
  );

  ot_low_run #(
      .ACC_W(ACC_W)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .tick_i (tick),
      .phase_i(phase),
      .line_i (line_i),
      .long_o (long_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The increment is the channel's active setting, which changes only at
  // idle points (spec 2.3); the identity of spec 4.6 is stated for a
  // constant one. It is free in reset and held from the last reset cycle on.
  logic [ACC_W-1:0] inc_q;
  always_ff @(posedge clk_i) inc_q <= baud_inc_i;
  always_comb if (rst_ni && !init_q) assume (baud_inc_i == inc_q);

  // ------------------------------------------------------------ reference
  // The present low run, from the wrapper's own copy of the line: n0 is its
  // first cycle (the line 1 in the cycle before, or reset). The product
  // (n - n0) * inc is formed exactly, in SumW bits with no wrap, as the
  // difference of two terms: run_sum, the phase of cycle n0 with the
  // increment added once for every clock after it, and run_start, that
  // phase. Neither the unit's tick count nor its phase compare enters it.
  // Once the product has reached two periods the comparison is settled for
  // the rest of the run, since a longer run's product is no smaller: a flag
  // holds it and the sum stops growing. PDR proves the unit against this
  // form; h_ref_product (task prove_ref) proves it equal to the clock count
  // times the increment, a multiplier across which PDR finds no invariant
  // within the time-out.
  logic             ref_prev_q;
  logic [ACC_W-1:0] ref_start_q;
  logic [ SumW-1:0] ref_sum_q;  // the next clock's run_sum, were the run to go on
  logic             ref_sat_q;  // the run's product reached two periods
  logic             ref_first;
  logic             ref_on;
  logic [ACC_W-1:0] run_start;
  logic [ SumW-1:0] run_sum;
  logic [ SumW-1:0] run_product;
  logic             ref_long;

  assign ref_first = !line_i && ref_prev_q;
  assign ref_on = !line_i && !ref_prev_q;
  assign run_start = ref_first ? phase : ref_start_q;
  assign run_sum = ref_first ? SumW'(phase) : ref_sum_q;
  assign run_product = run_sum - SumW'(run_start);
  assign ref_long = ref_on && (ref_sat_q || (run_product >= ProdLong));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_prev_q  <= 1'b1;
      ref_start_q <= '0;
      ref_sum_q   <= '0;
      ref_sat_q   <= 1'b0;
    end else begin
      ref_prev_q <= line_i;
      if (!line_i) begin
        ref_start_q <= run_start;
        ref_sat_q   <= ref_long;
        if (!ref_long) begin
          ref_sum_q <= run_sum + SumW'(baud_inc_i);
        end
      end
    end
  end

  // The reference as the specification states it: the run's clocks n - n0,
  // saturating at two periods' worth of clocks at the smallest increment
  // (1), and their product with the increment. From that count on the
  // product has reached two periods at every increment but 0, and at 0 it
  // never does, so a longer run compares alike.
  localparam int unsigned CntW = $clog2(TwoPeriods + 1);
  localparam int unsigned MulW = CntW + ACC_W;
  localparam logic [CntW-1:0] CntSat = CntW'(TwoPeriods);
  localparam logic [MulW-1:0] MulLong = MulW'(TwoPeriods);

  logic [CntW-1:0] ref_cnt_q;
  logic [CntW-1:0] run_clocks;
  logic            mul_long;

  always_comb begin
    run_clocks = '0;
    if (ref_on) begin
      run_clocks = (ref_cnt_q == CntSat) ? CntSat : ref_cnt_q + CntW'(1);
    end
  end
  assign mul_long = ref_on && (MulW'(run_clocks) * MulW'(baud_inc_i) >= MulLong);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cnt_q <= '0;
    end else begin
      ref_cnt_q <= run_clocks;
    end
  end

  // ------------------------------------------------------------ properties
  // long_o is exactly the reference: never for a run shorter than two tick
  // periods (so never for a pulse under two ticks), always from the clock
  // the run reaches them, at every increment.
  p_low_long_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (long_o == ref_long));
  // The reference's sum form is the clock count times the increment. Its
  // induction lemmas: the count stays within its saturation; after a clock
  // of the run the flag is that clock's comparison, and short of it the
  // next clock's sum less the start phase is the next clock's count times
  // the increment.
  h_ref_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_long == mul_long));
  h_ref_cnt_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_cnt_q <= CntSat));
  h_ref_sat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_prev_q || (ref_sat_q == (MulW'(
      ref_cnt_q) * MulW'(inc_q) >= MulLong))));
  h_ref_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ref_prev_q || ref_sat_q || (MulW'(
      ref_sum_q - SumW'(ref_start_q)) == (MulW'(ref_cnt_q) + MulW'(1)) * MulW'(inc_q))));

  // Once long, the run stays long while the line stays low.
  logic long_q;  // long_o in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= 1'b0;
    end else begin
      long_q <= long_o;
    end
  end

  p_low_long_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!long_q || line_i || long_o));

  // Reachability: long through the phase compare (two ticks, the phase back
  // at or past its value in the run's first cycle) and first through a
  // third tick (the phase still short of it with two); a run that ends one
  // clock before it would have been long.
  logic one_short_q;  // the last cycle's run was one clock short of long
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      one_short_q <= 1'b0;
    end else begin
      one_short_q <= ref_on && !ref_long && (run_product + SumW'(baud_inc_i) >= ProdLong);
    end
  end

  c_long_phase :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (long_o && !long_q && (dut.run_ticks ==
      TicksPhase)));
  c_long_ticks :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (long_o && !long_q && (dut.run_ticks ==
      TicksLong)));
  c_run_one_short :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (one_short_q && line_i));

endmodule
