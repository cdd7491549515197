// Glitch filter on the synchronized line: a saturating two-bit counter
// stepped on the oversample tick. The output flips only when the count
// saturates at the new level, i.e. after three net samples of it.
`include "ot_assert.svh"

module ot_glitch_filter (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic tick_i,
    input  logic line_i,
    output logic line_o
);

  localparam logic [1:0] CntMax = 2'd3;
  localparam logic [1:0] CntMin = 2'd0;

  logic [1:0] cnt_q;
  logic [1:0] cnt_d;
  logic       line_q;
  logic       line_d;

  // Off ticks both flops hold, so the filter time scales with the bit rate.
  always_comb begin
    cnt_d  = cnt_q;
    line_d = line_q;
    if (tick_i) begin
      if (line_i) begin
        cnt_d = (cnt_q == CntMax) ? CntMax : cnt_q + 2'd1;
      end else begin
        cnt_d = (cnt_q == CntMin) ? CntMin : cnt_q - 2'd1;
      end
      if (cnt_d == CntMax) begin
        line_d = 1'b1;
      end else if (cnt_d == CntMin) begin
        line_d = 1'b0;
      end
    end
  end

  // Reset to a saturated idle-high line so that nothing after reset looks
  // like a start edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q  <= CntMax;
      line_q <= 1'b1;
    end else begin
      cnt_q  <= cnt_d;
      line_q <= line_d;
    end
  end

  assign line_o = line_q;

`ifndef SYNTHESIS
  // A saturated count always agrees with the output level.
  `OT_ASSERT(a_high_at_max, cnt_q == CntMax |-> line_q)
  `OT_ASSERT(a_low_at_min, cnt_q == CntMin |-> !line_q)
  // The count saturates instead of wrapping.
  `OT_ASSERT(a_saturate_high, tick_i && line_i && cnt_q == CntMax |=> cnt_q == CntMax)
  `OT_ASSERT(a_saturate_low, tick_i && !line_i && cnt_q == CntMin |=> cnt_q == CntMin)
  // Nothing moves between ticks.
  `OT_ASSERT(a_hold_off_tick, !tick_i |=> $stable(cnt_q) && $stable(line_q))
  // The output only changes together with a step into saturation.
  `OT_ASSERT(a_flip_at_saturation, line_d != line_q |=> cnt_q == CntMax || cnt_q == CntMin)
  // Tick samples against the output level since the count last saturated at
  // that level: a flip comes on the third such sample at the earliest, so a
  // pulse sampled at most twice from saturation never flips the output.
  logic [1:0] sva_against_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_against_q <= '0;
    end else if (tick_i) begin
      if (cnt_d == (line_d ? CntMax : CntMin)) begin
        sva_against_q <= '0;
      end else if ((line_i != line_q) && (sva_against_q != 2'd3)) begin
        sva_against_q <= sva_against_q + 2'd1;
      end
    end
  end
  `OT_ASSERT(a_flip_needs_three, line_d != line_q |-> sva_against_q >= 2'd2)
`endif

endmodule
