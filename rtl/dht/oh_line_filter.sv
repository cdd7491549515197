// Glitch filter of one sensor line: a new level passes once the synchronized
// line has held it for LEN consecutive cycles, so both edges of a clean pulse
// are delayed alike and a pulse of fewer than LEN samples never passes.
`include "ot_assert.svh"

module oh_line_filter #(
    parameter int unsigned LEN = 50
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic line_i,
    output logic line_o
);

  localparam int unsigned CntW = 6;
  localparam logic [CntW-1:0] CntLast = CntW'(LEN - 1);

  if (LEN < 1 || LEN > 63) begin : g_bad_len
    $fatal(1, "oh_line_filter: LEN must be 1..63");
  end

  logic            out_q;
  logic [CntW-1:0] cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= 1'b1;
      cnt_q <= '0;
    end else if (line_i == out_q) begin
      cnt_q <= '0;
    end else if (cnt_q >= CntLast) begin
      out_q <= line_i;
      cnt_q <= '0;
    end else begin
      cnt_q <= cnt_q + 1'b1;
    end
  end

  assign line_o = out_q;

`ifndef SYNTHESIS
  // Reference: how many consecutive cycles the input has differed from the
  // output's present level, and how long the output has held that level,
  // each counted independently. The run starts from zero in the cycle in
  // which the output takes a new level: an input already back at the old
  // level there differs from the new one only from that cycle on.
  logic [CntW:0] sva_diff_run_q;
  logic [CntW:0] sva_diff_run;
  logic [CntW:0] sva_hold_q;
  logic          sva_prev_out_q;
  assign sva_diff_run = (out_q != sva_prev_out_q) ? '0 : sva_diff_run_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_diff_run_q <= '0;
      sva_hold_q     <= '0;
      sva_prev_out_q <= 1'b1;
    end else begin
      sva_prev_out_q <= out_q;
      if (line_i == out_q) begin
        sva_diff_run_q <= '0;
      end else if (!(&sva_diff_run)) begin
        sva_diff_run_q <= sva_diff_run + 1'b1;
      end
      if (out_q != sva_prev_out_q) begin
        sva_hold_q <= (CntW + 1)'(1);
      end else if (!(&sva_hold_q)) begin
        sva_hold_q <= sva_hold_q + 1'b1;
      end
    end
  end
  // The output takes a level only after the input showed it for LEN cycles
  // in a row, and only the input's own level; so every output level lasts
  // at least LEN cycles.
  `OT_ASSERT(a_pass_after_len, (out_q != sva_prev_out_q) |-> ($past(sva_diff_run)
                               == (CntW + 1)'(LEN - 1)) && (out_q == $past(line_i)))
  `OT_ASSERT(a_min_level, (out_q != sva_prev_out_q) |-> (sva_hold_q >= (CntW + 1)'(LEN)))
`endif

endmodule
