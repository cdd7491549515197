// Glitch filter on the synchronized line: a saturating two-bit counter
// stepped on the oversample tick. The output flips after three net tick
// samples of the new level and one clock sample of it beyond those three;
// a set from the receiver saturates it high.
`include "ot_assert.svh"

module ot_glitch_filter (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tick_i,
    input  logic line_i,
    // The receiver read a stop bit high that the count has not passed.
    input  logic set_i,
    output logic line_o
);

  localparam logic [1:0] CntMax = 2'd3;
  localparam logic [1:0] CntMin = 2'd0;
  // The count one step short of saturation at either level.
  localparam logic [1:0] CntBelowMax = CntMax - 2'd1;
  localparam logic [1:0] CntAboveMin = CntMin + 2'd1;
  localparam int unsigned PrevTicks = 2;
  // Index of the clock sample taken before the first of the three ticks
  // that end a count.
  localparam int unsigned PrevOldest = PrevTicks - 1;

  logic [          1:0] cnt_q;
  logic [          1:0] cnt_d;
  logic                 line_q;
  logic                 line_d;
  logic                 flip_wait_q;  // a flip waits for this cycle's sample
  logic                 flip_wait_d;
  logic                 line_prev_q;  // line_i one cycle earlier
  logic [PrevTicks-1:0] prev_at_tick_q;  // line_prev_q at the last two ticks, [0] newer
  logic [PrevTicks-1:0] prev_at_tick_d;
  logic [          1:0] cnt_decided;  // the count after a waiting flip is decided
  logic                 line_decided;
  logic [          1:0] cnt_step;
  logic                 flip_level;
  logic                 flip;

  // A waiting flip completes when the clock after its third tick still shows
  // the new level and is abandoned one count short of it otherwise. A set
  // replaces either with the saturated high level, from which this cycle's
  // tick still steps.
  always_comb begin
    cnt_decided  = cnt_q;
    line_decided = line_q;
    if (set_i) begin
      cnt_decided  = CntMax;
      line_decided = 1'b1;
    end else if (flip_wait_q && (line_i != line_q)) begin
      cnt_decided  = line_i ? CntMax : CntMin;
      line_decided = line_i;
    end
  end

  // Off ticks the count, the output and the tick history hold, so the filter
  // time scales with the bit rate. Three consecutive tick samples can lie
  // less than two tick periods apart, so a pulse under two ticks can cover
  // three of them; it cannot also cover the clock before the first or the
  // clock after the third, which a flip needs as well.
  always_comb begin
    cnt_d          = cnt_decided;
    line_d         = line_decided;
    flip_wait_d    = 1'b0;
    prev_at_tick_d = prev_at_tick_q;
    cnt_step       = cnt_decided;
    flip_level     = !line_decided;
    flip           = 1'b0;
    if (tick_i) begin
      if (line_i) begin
        cnt_step = (cnt_decided == CntMax) ? CntMax : cnt_decided + 2'd1;
      end else begin
        cnt_step = (cnt_decided == CntMin) ? CntMin : cnt_decided - 2'd1;
      end
      flip = (cnt_step == (flip_level ? CntMax : CntMin));
      if (flip && (prev_at_tick_q[PrevOldest] == flip_level)) begin
        cnt_d  = cnt_step;
        line_d = flip_level;
      end else if (flip) begin
        cnt_d       = flip_level ? CntBelowMax : CntAboveMin;
        flip_wait_d = 1'b1;
      end else begin
        cnt_d = cnt_step;
      end
      prev_at_tick_d = {prev_at_tick_q[PrevTicks-2:0], line_prev_q};
    end
  end

  // Reset to a saturated idle-high line so that nothing after reset looks
  // like a start edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q          <= CntMax;
      line_q         <= 1'b1;
      flip_wait_q    <= 1'b0;
      line_prev_q    <= 1'b1;
      prev_at_tick_q <= '1;
    end else begin
      cnt_q          <= cnt_d;
      line_q         <= line_d;
      flip_wait_q    <= flip_wait_d;
      line_prev_q    <= line_i;
      prev_at_tick_q <= prev_at_tick_d;
    end
  end

  // In the cycle after the third tick the output already follows the line,
  // so on a clean line every edge appears in the same cycle as it would with
  // the plain counter, and bit centres keep their place.
  assign line_o = flip_wait_q ? line_i : line_q;

`ifndef SYNTHESIS
  // A saturated count always agrees with the output level, and a waiting
  // flip holds the count one short of the other level.
  `OT_ASSERT(a_high_at_max, cnt_q == CntMax |-> line_q)
  `OT_ASSERT(a_low_at_min, cnt_q == CntMin |-> !line_q)
  `OT_ASSERT(a_wait_one_short, flip_wait_q |-> cnt_q == (line_q ? CntAboveMin : CntBelowMax))
  // The count saturates instead of wrapping.
  `OT_ASSERT(a_saturate_high,
             tick_i && !flip_wait_q && !set_i && line_i && cnt_q == CntMax |=> cnt_q == CntMax)
  `OT_ASSERT(a_saturate_low,
             tick_i && !flip_wait_q && !set_i && !line_i && cnt_q == CntMin |=> cnt_q == CntMin)
  // Nothing moves between ticks but the decision of a waiting flip or a set.
  `OT_ASSERT(a_hold_off_tick, !tick_i && !flip_wait_q && !set_i |=> $stable({cnt_q, line_q}))
  `OT_ASSERT(a_history_off_tick, !tick_i |=> $stable(prev_at_tick_q))
  // A flip waits on a tick and for one cycle only.
  `OT_ASSERT(a_wait_from_tick, flip_wait_d |-> tick_i)
  `OT_ASSERT(a_wait_one_cycle, flip_wait_q |=> !flip_wait_q)
  // The output only changes together with a step into saturation, or by a
  // set, after which it is high with no flip waiting.
  `OT_ASSERT(a_flip_at_saturation,
             line_d != line_q && !set_i |=> cnt_q == CntMax || cnt_q == CntMin)
  `OT_ASSERT(a_set_high, set_i |=> line_q && !flip_wait_q && cnt_q >= CntBelowMax)
  // A flip needs the new level on one clock sample beyond its three ticks:
  // the clock before the first of them, or the clock after the third.
  `OT_ASSERT(
      a_flip_on_tick_prev,
      line_d != line_q && !flip_wait_q && !set_i |-> tick_i && prev_at_tick_q[PrevOldest] == line_d)
  `OT_ASSERT(a_flip_after_tick, line_d != line_q && flip_wait_q && !set_i |-> line_i == line_d)
  // The output follows the line only in the cycle that decides a flip.
  `OT_ASSERT(a_output_source, line_o == (flip_wait_q ? line_i : line_q))
  // Tick samples against the output level since the count last saturated at
  // that level: a flip comes on the third such sample at the earliest, so a
  // pulse sampled at most twice from saturation never flips the output.
  logic [1:0] sva_against_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_against_q <= '0;
    end else if (set_i) begin
      // A set starts the count against the high level, with this tick's sample.
      sva_against_q <= (tick_i && !line_i) ? 2'd1 : 2'd0;
    end else if (cnt_d == (line_d ? CntMax : CntMin)) begin
      sva_against_q <= '0;
    end else if (tick_i && (line_i != line_q) && (sva_against_q != 2'd3)) begin
      sva_against_q <= sva_against_q + 2'd1;
    end
  end
  `OT_ASSERT(a_flip_needs_three,
             line_d != line_q && !flip_wait_q && !set_i |-> sva_against_q >= 2'd2)
  `OT_ASSERT(a_wait_after_three, flip_wait_q |-> sva_against_q == 2'd3)
`endif

endmodule
