// Formal wrapper for os_line_filter: with a length L of 1 or more, the
// output takes a new level only once the line has held it for L cycles, and
// then at once, so pulses shorter than L never pass and both edges of a
// passing pulse are delayed alike, whatever the length was before; two
// output edges are never closer than the least length of the later one's
// cycle and the cycle before, on which the decoder's timestamp order rests.

module fv_os_line_filter
  import os_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  line_i,
    input logic [FilterLenW-1:0] len_i
);

  localparam int unsigned RunW = FilterLenW + 1;
  localparam logic [RunW-1:0] RunMax = '1;

  logic line_o;
  // Unused: the rules below hold for any length history, without the
  // block's rule that a length changes only while no filter holds a change.
  logic holds;

  // The synchronized line and the active length are free: the length may
  // change in any cycle (at an adoption), the rules below hold against the
  // length of the current cycle.
  os_line_filter dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .line_i (line_i),
      .len_i  (len_i),
      .line_o (line_o),
      .holds_o(holds)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ reference
  // How many consecutive cycles, this one included, the line has had its
  // present level since reset (saturating).
  logic            line_last_q;
  logic [RunW-1:0] run_q;
  logic [RunW-1:0] run;
  logic            filtered;

  assign run = ((run_q != '0) && (line_i == line_last_q)) ? ((run_q == RunMax) ? RunMax : run_q + 1'b1)
                                                           : RunW'(1);
  assign filtered = len_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_last_q <= 1'b1;
      run_q       <= '0;
    end else begin
      line_last_q <= line_i;
      run_q       <= run;
    end
  end

  // Output edges as the decoder sees them (its previous sample resets to 1),
  // the length of the previous cycle (0 in reset, as in the decoder) and
  // the cycles since the last output edge before this cycle, from reset
  // (saturating).
  logic                  out_prev_q;
  logic [FilterLenW-1:0] len_prev_q;
  logic [      RunW-1:0] since_edge_q;
  logic                  out_edge;
  logic [FilterLenW-1:0] len_least;
  assign out_edge  = line_o != out_prev_q;
  assign len_least = (len_i < len_prev_q) ? len_i : len_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_prev_q   <= 1'b1;
      len_prev_q   <= '0;
      since_edge_q <= '0;
    end else begin
      out_prev_q <= line_o;
      len_prev_q <= len_i;
      if (out_edge) begin
        since_edge_q <= RunW'(1);
      end else if (since_edge_q != RunMax) begin
        since_edge_q <= since_edge_q + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------ properties
  // A level reaches the output only once the line has held it for L cycles.
  p_flip_needs_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!($past(
      rst_ni && filtered
  ) && filtered && (line_o != $past(
      line_o
  ))) || $past(
      RunW'(len_i) <= run
  )));
  // And then it does, with no further delay: the delay is exactly L.
  p_pass_at_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!($past(
      rst_ni && filtered && (line_i != line_o) && (RunW'(len_i) <= run)
  ) && filtered) || (line_o == $past(
      line_i
  ))));

  // An output edge comes at least min(L, L of the cycle before) cycles after
  // the previous one: the least delay the decoder's correction assumes.
  p_edge_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_edge || (since_edge_q >= RunW'(
      len_least))));

  // ------------------------------------------------------------ reachability
  // A two-cycle pulse removed at L = 3, a three-cycle pulse passed at L = 3,
  // a level passed at the longest length, an edge that passed under length 1
  // shown in the first cycle of length 15.
  c_pulse_removed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((len_i == 4'd3) && (line_i == line_o) && (
      line_last_q != line_i) && (run_q == RunW'(2)) && (line_o == $past(
      line_o
  ))));
  c_pulse_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((len_i == 4'd3) && (line_o != $past(
      line_o
  )) && $past(
      filtered && (run == RunW'(3))
  )));
  c_flip_at_15 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((len_i == 4'd15) && (line_o != $past(
      line_o
  )) && $past(
      len_i == 4'd15
  )));
  c_edge_after_growth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((len_i == 4'd15) && (len_prev_q == 4'd1) &&
      out_edge && (since_edge_q == RunW'(1))));

endmodule
