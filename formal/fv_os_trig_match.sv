// Formal wrapper for os_trig_match: a hit only in a word-done cycle and
// never on a stale word, a full word's hit exactly as the spec's sequence
// rule over a reference history of the transfer's full words, and a partial
// word's only on its own enable.

module fv_os_trig_match
  import os_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input os_bus_cfg_t                cfg_i,
    input logic                       clear_i,
    input logic                       full_i,
    input logic                       partial_i,
    input logic                       stale_i,
    input logic        [WordNumW-1:0] wnum_i,
    input logic        [PatWords-1:0] mosi_match_i,
    input logic        [PatWords-1:0] miso_match_i,
    input logic                       fire_i
);

  localparam int unsigned HistWords = PatWords - 1;
  localparam logic [1:0] NFullMax = 2'd3;

  logic hit_o;
  logic trigger_o;

  os_trig_match dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .clear_i     (clear_i),
      .full_i      (full_i),
      .partial_i   (partial_i),
      .stale_i     (stale_i),
      .wnum_i      (wnum_i),
      .mosi_match_i(mosi_match_i),
      .miso_match_i(miso_match_i),
      .fire_i      (fire_i),
      .hit_o       (hit_o),
      .trigger_o   (trigger_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ environment
  // None: every input is free. The decoder never gives a full and a partial
  // word in one cycle (p_one_kind_of_done), so the two exact rules below are
  // each stated for a word of one kind only; the history is a function of
  // the full words since the clear alone, so no rule needs the settings held.

  // ------------------------------------------------------------ reference
  // The element matches of the last three full words of this transfer,
  // newest first, and how many full words the transfer has had (at most 3
  // counted).
  logic [HistWords-1:0][PatWords-1:0] hist_q;
  logic [          1:0]               nfull_q;
  logic [ PatWords-1:0]               elem;
  logic                               exp_pat;
  logic                               exp_nth;

  assign elem = mosi_match_i & miso_match_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q  <= '0;
      nfull_q <= '0;
    end else if (clear_i) begin
      hist_q  <= '0;
      nfull_q <= '0;
    end else if (full_i) begin
      hist_q <= {hist_q[HistWords-2:0], elem};
      if (nfull_q != NFullMax) begin
        nfull_q <= nfull_q + 1'b1;
      end
    end
  end

  // The pattern: the newest pat_len full words of the transfer matched
  // elements 0 .. pat_len - 1 in order, this word the last element.
  always_comb begin
    case (cfg_i.pat_len)
      PatLenW'(1): exp_pat = elem[0];
      PatLenW'(2): exp_pat = (nfull_q >= 2'd1) && hist_q[0][0] && elem[1];
      PatLenW'(3): exp_pat = (nfull_q >= 2'd2) && hist_q[1][0] && hist_q[0][1] && elem[2];
      PatLenW'(4):
      exp_pat = (nfull_q >= 2'd3) && hist_q[2][0] && hist_q[1][1] && hist_q[0][2] && elem[3];
      default: exp_pat = 1'b0;
    endcase
  end
  assign exp_nth = (cfg_i.trig_word_n != '0) && ({1'b0, wnum_i} + 1'b1 == {1'b0, cfg_i.trig_word_n});

  // ------------------------------------------------------------ properties
  // A hit only in the done cycle of a word, and never on a stale word (one
  // in progress at an arm), so such a word cannot count towards a capture's
  // trigger.
  p_hit_only_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!hit_o || ((full_i || partial_i) &&
      !stale_i)));
  // A full word hits exactly on the pattern sequence within its transfer or
  // as the n-th full word: a sequence split by a release or a change of the
  // settings never hits.
  p_full_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(full_i && !partial_i && !stale_i) || (
      hit_o == (exp_pat || exp_nth))));
  // A partial word hits only on its own enable, never by pattern or count.
  p_partial_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(partial_i && !full_i && !stale_i) || (
      hit_o == cfg_i.trig_partial_en)));

  // ------------------------------------------------------------ reachability
  // A four-word sequence hits, a sequence broken by a clear, overlapping
  // hits of a repeated pattern, a triggering partial word.
  c_seq_four :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (hit_o && full_i && (cfg_i.pat_len ==
      PatLenW'(4)) && (cfg_i.trig_word_n == '0)));
  logic elem0_last_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem0_last_q <= 1'b0;
    end else if (full_i) begin
      elem0_last_q <= elem[0];
    end
  end
  c_seq_broken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (full_i && (cfg_i.pat_len == PatLenW'(2)) &&
      elem[1] && elem0_last_q && (nfull_q == '0) && !hit_o));
  c_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (hit_o && full_i && (cfg_i.pat_len ==
      PatLenW'(2)) && (cfg_i.trig_word_n == '0) && (nfull_q == 2'd2) && hist_q[1][0] && hist_q[0][0] &&
      hist_q[0][1]));
  c_partial_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (trigger_o && partial_i && !full_i));

endmodule
