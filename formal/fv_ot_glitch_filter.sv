// Formal wrapper for ot_glitch_filter: from a saturated count, one pulse of
// any length against the output level, under free ticks and with free sets
// before it, flips the output only when it covers three tick samples and
// one clock sample beyond them; a set leaves the output high and the count
// saturated, stepped by its own cycle's tick.

module fv_ot_glitch_filter (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic line_i,
    input logic set_i,
    // Solver's choices: start the pulse now (if saturated), end it now.
    input logic pulse_start_i,
    input logic pulse_end_i
);

  localparam logic [1:0] CntMax = 2'd3;
  localparam logic [1:0] CntMin = 2'd0;
  localparam logic [1:0] CntBelowMax = CntMax - 2'd1;
  localparam logic [1:0] PulseTicksTwo = 2'd2;
  // Tick samples that end a count from saturation to the other level.
  localparam logic [1:0] PulseTicksFlip = 2'd3;

  typedef enum logic [1:0] {
    PH_FREE  = 2'd0,
    PH_PULSE = 2'd1,
    PH_AFTER = 2'd2
  } phase_e;

  logic line_o;

  ot_glitch_filter dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick_i(tick_i),
      .line_i(line_i),
      .set_i (set_i),
      .line_o(line_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ stimulus
  phase_e       phase_q;
  phase_e       phase_d;
  logic         level_q;
  logic         line_prev_q;  // line_i one cycle earlier, the wrapper's own copy
  logic   [1:0] pulse_ticks_q;  // tick samples of the pulse so far, saturating
  logic         lead_q;  // the pulse's first sample is no tick sample
  logic         beyond_q;  // a pulse sample came after its third tick sample
  logic         saturated;
  logic         pulse_first;
  logic         in_pulse;
  logic         after_pulse;
  logic         beyond_now;
  logic         flip_allowed;
  logic         level;

  // Saturated at the output level, no flip waiting, and the line at that
  // level in the cycle before, so that the pulse starts at the cycle given.
  assign saturated = !dut.flip_wait_q && (line_prev_q == line_o)
      && (((dut.cnt_q == CntMax) && line_o) || ((dut.cnt_q == CntMin) && !line_o));
  assign pulse_first = (phase_q == PH_FREE) && pulse_start_i && saturated;
  assign in_pulse = pulse_first || ((phase_q == PH_PULSE) && !pulse_end_i);
  assign after_pulse = (phase_q == PH_AFTER) || ((phase_q == PH_PULSE) && pulse_end_i);
  assign level = pulse_first ? line_o : level_q;
  assign beyond_now = in_pulse && (pulse_ticks_q == PulseTicksFlip);
  // Three tick samples and a clock sample of the pulse before the first of
  // them (its first sample is no tick) or after the third.
  assign flip_allowed = (pulse_ticks_q == PulseTicksFlip) && (lead_q || beyond_q || beyond_now);

  always_comb begin
    phase_d = phase_q;
    if (pulse_first) begin
      phase_d = PH_PULSE;
    end else if (after_pulse) begin
      phase_d = PH_AFTER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PH_FREE;
      level_q       <= 1'b1;
      line_prev_q   <= 1'b1;
      pulse_ticks_q <= '0;
      lead_q        <= 1'b0;
      beyond_q      <= 1'b0;
    end else begin
      phase_q     <= phase_d;
      line_prev_q <= line_i;
      if (pulse_first) begin
        level_q <= line_o;
        lead_q  <= !tick_i;
      end
      if (in_pulse && tick_i && (pulse_ticks_q != PulseTicksFlip)) begin
        pulse_ticks_q <= pulse_ticks_q + 2'd1;
      end
      if (beyond_now) begin
        beyond_q <= 1'b1;
      end
    end
  end

  // The pulse: the line against the saturated level for as many cycles as
  // the solver likes, ticks free, then back at the level for good. The line
  // is the synchronizer's output, so these are the scenario's definition,
  // not a design obligation. Sets come only before the pulse: the receiver
  // sets the filter high whatever the line does, which no pulse bound
  // describes.
  always_comb begin
    if (rst_ni && in_pulse) begin
      assume (line_i == !level);
    end
    if (rst_ni && after_pulse) begin
      assume (line_i == level_q);
    end
    if (rst_ni && (in_pulse || after_pulse)) begin
      assume (!set_i);
    end
  end

  // ------------------------------------------------------------ properties
  // The output keeps the saturated level through the pulse and after it
  // unless the pulse covers three tick samples and one clock sample beyond
  // them. A pulse shorter than two tick periods never does (spec 4.2), so
  // it never flips the output, whatever the tick period.
  p_pulse_no_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q == PH_FREE) || (line_o == level_q
      ) || flip_allowed));

  // The design-side form, also asserted in the RTL: a flip comes only on at
  // least the third tick sample against the output level since the count
  // last saturated at that level, or since a set, which counts its own
  // cycle's tick sample of 0 against the high level.
  logic [1:0] against_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      against_q <= '0;
    end else if (set_i) begin
      against_q <= (tick_i && !line_i) ? 2'd1 : 2'd0;
    end else if (dut.cnt_d == (dut.line_d ? CntMax : CntMin)) begin
      against_q <= '0;
    end else if (tick_i && (line_i != dut.line_q) && (against_q != 2'd3)) begin
      against_q <= against_q + 2'd1;
    end
  end

  p_flip_needs_three :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((dut.line_d == dut.line_q) || set_i ||
      (against_q >= 2'd2)));

  // After a set the output is high with no flip waiting and the count
  // saturated high, one short of it where the set cycle's tick sampled 0
  // (spec 4.2, "Set"). The output in the set cycle itself is the state's.
  logic set_q;  // the last cycle had a set
  logic set_step_low_q;  // ... and a tick that sampled 0
  logic set_out_q;  // the output the state gave in that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q          <= 1'b0;
      set_step_low_q <= 1'b0;
      set_out_q      <= 1'b1;
    end else begin
      set_q          <= set_i;
      set_step_low_q <= set_i && tick_i && !line_i;
      set_out_q      <= dut.flip_wait_q ? line_i : dut.line_q;
    end
  end

  p_set_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!set_q || (line_o && dut.line_q &&
      !dut.flip_wait_q && (dut.cnt_q == (set_step_low_q ? CntBelowMax : CntMax)))));
  p_set_output_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!set_i || (line_o == (dut.flip_wait_q ?
      line_i : dut.line_q))));

  // Reachability: a two-sample pulse has brought the count one step from
  // the other end; a pulse of exactly three tick samples and nothing beyond
  // them has had its flip wait and be abandoned; a flip has completed
  // through flip_wait; a pulse has flipped the output.
  c_two_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q == PH_AFTER) && (pulse_ticks_q ==
      PulseTicksTwo)));
  c_flip_abandoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (after_pulse && (pulse_ticks_q == PulseTicksFlip) &&
      !lead_q && !beyond_q && dut.flip_wait_q && (line_o == level_q)));
  c_flip_wait_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q == PH_PULSE) && dut.flip_wait_q &&
      (line_o != level_q)));
  c_pulse_flips :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q != PH_FREE) && (line_o !=
      level_q) && lead_q));
  // A set raises a low output, one replaces a waiting flip, and a pulse
  // against the high level begins in the cycle after a set.
  c_set_from_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (set_q && !set_out_q));
  c_set_in_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (set_i && dut.flip_wait_q));
  c_pulse_after_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (set_q && pulse_first && line_o));

endmodule
