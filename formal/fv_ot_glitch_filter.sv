// Formal wrapper for ot_glitch_filter: from a saturated count, one pulse of
// at most two tick samples against the output level never flips the output.

module fv_ot_glitch_filter (
    input logic clk_i,
    input logic rst_ni,
    input logic tick_i,
    input logic line_i,
    // Solver's choices: start the pulse now (if saturated), end it now.
    input logic pulse_start_i,
    input logic pulse_end_i
);

  localparam logic [1:0] CntMax = 2'd3;
  localparam logic [1:0] CntMin = 2'd0;
  localparam logic [1:0] PulseTicksMax = 2'd2;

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
  logic   [1:0] pulse_ticks_q;
  logic         saturated;
  logic         pulse_first;
  logic         in_pulse;
  logic         after_pulse;
  logic         level;

  assign saturated = ((dut.cnt_q == CntMax) && line_o) || ((dut.cnt_q == CntMin) && !line_o);
  assign pulse_first = (phase_q == PH_FREE) && pulse_start_i && saturated;
  assign in_pulse = pulse_first || ((phase_q == PH_PULSE) && !pulse_end_i);
  assign after_pulse = (phase_q == PH_AFTER) || ((phase_q == PH_PULSE) && pulse_end_i);
  assign level = pulse_first ? line_o : level_q;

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
      pulse_ticks_q <= '0;
    end else begin
      phase_q <= phase_d;
      if (pulse_first) begin
        level_q <= line_o;
      end
      if (in_pulse && tick_i) begin
        pulse_ticks_q <= pulse_ticks_q + 2'd1;
      end
    end
  end

  // The pulse: the line against the saturated level, sampled on at most two
  // ticks, then back at the level for good. The line is the synchronizer's
  // output, so these are the scenario's definition, not a design obligation.
  always_comb begin
    if (rst_ni && in_pulse) begin
      assume (line_i == !level);
    end
    if (rst_ni && in_pulse && tick_i) begin
      assume (pulse_ticks_q < PulseTicksMax);
    end
    if (rst_ni && after_pulse) begin
      assume (line_i == level_q);
    end
  end

  // ------------------------------------------------------------ properties
  // The output keeps the saturated level through the pulse and after it.
  p_pulse_no_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q == PH_FREE) || (line_o == level_q
      )));

  // The design-side form, also asserted in the RTL: a flip comes only on at
  // least the third tick sample against the output level since the count
  // last saturated at that level.
  logic [1:0] against_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      against_q <= '0;
    end else if (tick_i) begin
      if (dut.cnt_d == (dut.line_d ? CntMax : CntMin)) begin
        against_q <= '0;
      end else if ((line_i != line_o) && (against_q != 2'd3)) begin
        against_q <= against_q + 2'd1;
      end
    end
  end

  p_flip_needs_three :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((dut.line_d == line_o) || (against_q >=
      2'd2)));

  // Reachability of the worst case: a two-sample pulse has brought the count
  // one step from the other end.
  c_two_sample_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((phase_q == PH_AFTER) && (pulse_ticks_q ==
      PulseTicksMax)));

endmodule
