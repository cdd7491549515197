// Line filter for one synchronized SPI line: a new level passes once it has
// been seen on len_i consecutive cycles, so shorter pulses are removed and
// both edges of a passing pulse are delayed alike. Length 0 is a bypass.
`include "ot_assert.svh"

module os_line_filter
  import os_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  line_i,
    input  logic [FilterLenW-1:0] len_i,
    output logic                  line_o,
    output logic                  holds_o
);

  logic                  out_q;
  logic                  out_d;
  logic [FilterLenW-1:0] cnt_q;
  logic [FilterLenW-1:0] cnt_d;
  logic                  bypass;

  assign bypass = len_i == '0;

  // In the block a length changes only while the filter holds nothing, so
  // nothing is being counted then; the count is compared with ">=" so that
  // the filter alone, whose length may change in any cycle, never counts
  // past a shorter length and still passes a held change within it.
  always_comb begin
    out_d = out_q;
    cnt_d = '0;
    if (bypass) begin
      out_d = line_i;
    end else if (line_i != out_q) begin
      if (cnt_q >= len_i - 1'b1) begin
        out_d = line_i;
      end else begin
        cnt_d = cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= 1'b1;
      cnt_q <= '0;
    end else begin
      out_q <= out_d;
      cnt_q <= cnt_d;
    end
  end

  assign line_o  = bypass ? line_i : out_q;
  // A change is held while the synchronized level has not reached the
  // output; a bypassed filter holds nothing.
  assign holds_o = !bypass && (line_i != out_q);

`ifndef SYNTHESIS
  // A count in progress stays below the length it was counted against, and
  // the output moves only when that count completes.
  `OT_ASSERT(a_count_below_len, (cnt_q != '0) |-> (cnt_q < $past(len_i)))
  `OT_ASSERT(a_count_only_while_differs, (cnt_q != '0) |-> $past(line_i != out_q))
  // The filter holds a change exactly while its input and output differ,
  // and a filter that holds nothing starts the next cycle with no count.
  `OT_ASSERT(a_holds_def, holds_o == (line_i != line_o))
  `OT_ASSERT(a_no_hold_no_count, !holds_o |=> (cnt_q == '0))
  `OT_ASSERT(a_out_moves_after_len, ($past(rst_ni) && $past(!bypass) && (out_q != $past(out_q)
                                    )) |-> ($past(cnt_q) >= $past(len_i) - 1'b1))

  // Against the run of the line (consecutive cycles at its present level,
  // this one included, since reset): with a length of 1 or more, a level
  // reaches the output only once the line has held it for that length, and
  // then in the next cycle, so the delay is exactly the length and shorter
  // pulses never pass, whatever the length was before.
  localparam int unsigned SvaRunW = FilterLenW + 1;
  localparam logic [SvaRunW-1:0] SvaRunMax = '1;
  logic               sva_line_q;
  logic [SvaRunW-1:0] sva_run_q;
  logic [SvaRunW-1:0] sva_run;
  assign sva_run = ((sva_run_q != '0) && (line_i == sva_line_q)) ? ((sva_run_q == SvaRunMax) ?
      SvaRunMax : (sva_run_q + 1'b1)) : SvaRunW'(1);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_line_q <= 1'b1;
      sva_run_q  <= '0;
    end else begin
      sva_line_q <= line_i;
      sva_run_q  <= sva_run;
    end
  end
  `OT_ASSERT(a_flip_needs_len, $past(rst_ni && !bypass) && !bypass && (line_o != $past(line_o)
                               ) |-> $past(SvaRunW'(len_i) <= sva_run))
  `OT_ASSERT(a_pass_at_len,
             $past(rst_ni && !bypass && (line_i != line_o) && (SvaRunW'(len_i) <= sva_run))
             && !bypass |-> (line_o == $past(line_i)))

  // Two output edges are at least the shorter of this cycle's and the
  // previous cycle's length apart, for any length history: the decoder
  // takes that as the least delay of the edge it sees, and its timestamps
  // stay in order only if no edge can come sooner.
  logic                  sva_out_prev_q;
  logic [FilterLenW-1:0] sva_len_prev_q;
  logic [   SvaRunW-1:0] sva_since_edge_q;
  logic                  sva_edge;
  logic [FilterLenW-1:0] sva_len_least;
  assign sva_edge = line_o != sva_out_prev_q;
  assign sva_len_least = (len_i < sva_len_prev_q) ? len_i : sva_len_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_out_prev_q   <= 1'b1;
      sva_len_prev_q   <= '0;
      sva_since_edge_q <= '0;
    end else begin
      sva_out_prev_q <= line_o;
      sva_len_prev_q <= len_i;
      if (sva_edge) begin
        sva_since_edge_q <= SvaRunW'(1);
      end else if (sva_since_edge_q != SvaRunMax) begin
        sva_since_edge_q <= sva_since_edge_q + 1'b1;
      end
    end
  end
  `OT_ASSERT(a_edge_gap, sva_edge |-> (sva_since_edge_q >= SvaRunW'(sva_len_least)))
`endif

endmodule
