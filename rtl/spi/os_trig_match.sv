// SPI trigger conditions: masked word sequences of up to four full words on
// MOSI and MISO together, the n-th full word of a transfer and the partial
// word. The sequence history is kept as match progress and clears at
// chip-select edges.
`include "ot_assert.svh"

module os_trig_match
  import os_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  os_bus_cfg_t                cfg_i,
    input  logic                       clear_i,
    input  logic                       full_i,
    input  logic                       partial_i,
    input  logic                       stale_i,
    input  logic        [WordNumW-1:0] wnum_i,
    input  logic        [PatWords-1:0] mosi_match_i,
    input  logic        [PatWords-1:0] miso_match_i,
    input  logic                       fire_i,
    output logic                       hit_o,
    output logic                       trigger_o
);

  localparam int unsigned ProgW = PatWords - 1;

  // prog_q[j]: the last j+1 full words matched pattern elements 0..j, the
  // newest one element j.
  logic [   ProgW-1:0] prog_q;
  logic [   ProgW-1:0] prog_d;
  logic [PatWords-1:0] elem_match;
  logic                seq_match;
  logic                pat_hit;
  logic                nth_hit;
  logic                part_hit;

  // Framing and the pattern words themselves are the decoder's and lanes'.
  logic                unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.mode, cfg_i.cs_pol, cfg_i.lsb_first, cfg_i.width,
                        cfg_i.filter_len, cfg_i.rec_lines, cfg_i.pat_mosi, cfg_i.mask_mosi,
                        cfg_i.pat_miso, cfg_i.mask_miso};

  assign elem_match = mosi_match_i & miso_match_i;

  always_comb begin
    seq_match = 1'b0;
    case (cfg_i.pat_len)
      PatLenW'(1): seq_match = elem_match[0];
      PatLenW'(2): seq_match = prog_q[0] && elem_match[1];
      PatLenW'(3): seq_match = prog_q[1] && elem_match[2];
      PatLenW'(4): seq_match = prog_q[2] && elem_match[3];
      default:     seq_match = 1'b0;
    endcase
  end

  assign pat_hit  = full_i && seq_match;
  assign nth_hit  = full_i && (cfg_i.trig_word_n != '0) && (wnum_i == cfg_i.trig_word_n - 1'b1);
  assign part_hit = partial_i && cfg_i.trig_partial_en;

  always_comb begin
    prog_d = prog_q;
    if (clear_i) begin
      prog_d = '0;
    end else if (full_i) begin
      prog_d[0] = elem_match[0];
      for (int elem = 1; elem < ProgW; elem++) begin
        prog_d[elem] = prog_q[elem-1] && elem_match[elem];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
    end else begin
      prog_q <= prog_d;
    end
  end

  // A stale word began before the arm: it may not start a capture's trigger.
  assign hit_o     = (pat_hit || nth_hit || part_hit) && !stale_i;
  assign trigger_o = hit_o && fire_i;

`ifndef SYNTHESIS
  // A hit only in a word's done cycle, never on a stale word (one in
  // progress at an arm), so such a word cannot count towards a trigger.
  `OT_ASSERT(a_hit_with_word, hit_o |-> (full_i || partial_i) && !stale_i)
  `OT_ASSERT(a_no_clear_with_full, !(clear_i && full_i))
  // Progress of length j+1 needs progress of length j one word earlier.
  `OT_ASSERT(a_prog_chain, full_i |=> ((prog_q[ProgW-1:1] & ~$past(prog_q[ProgW-2:0])) == '0))

  // A full word hits exactly on the pattern sequence within its transfer
  // (the newest pat_len full words since the clear matched the elements in
  // order, kept here as the element matches of the last three full words)
  // or as the n-th full word; a partial word only on its own enable. So a
  // sequence split by a release or a change never hits.
  localparam logic [1:0] SvaNFullMax = 2'd3;
  logic [ProgW-1:0][PatWords-1:0] sva_hist_q;
  logic [      1:0]               sva_nfull_q;
  logic                           sva_pat_exp;
  logic                           sva_nth_exp;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_hist_q  <= '0;
      sva_nfull_q <= '0;
    end else if (clear_i) begin
      sva_hist_q  <= '0;
      sva_nfull_q <= '0;
    end else if (full_i) begin
      sva_hist_q <= {sva_hist_q[ProgW-2:0], elem_match};
      if (sva_nfull_q != SvaNFullMax) begin
        sva_nfull_q <= sva_nfull_q + 1'b1;
      end
    end
  end
  always_comb begin
    case (cfg_i.pat_len)
      PatLenW'(1): sva_pat_exp = elem_match[0];
      PatLenW'(2): sva_pat_exp = (sva_nfull_q >= 2'd1) && sva_hist_q[0][0] && elem_match[1];
      PatLenW'(3):
      sva_pat_exp = (sva_nfull_q >= 2'd2) && sva_hist_q[1][0] && sva_hist_q[0][1] && elem_match[2];
      PatLenW'(4):
      sva_pat_exp = (sva_nfull_q >= 2'd3) && sva_hist_q[2][0] && sva_hist_q[1][1]
          && sva_hist_q[0][2] && elem_match[3];
      default: sva_pat_exp = 1'b0;
    endcase
  end
  assign sva_nth_exp = (cfg_i.trig_word_n != '0)
      && (({1'b0, wnum_i} + 1'b1) == {1'b0, cfg_i.trig_word_n});
  `OT_ASSERT(a_full_hit_exact,
             full_i && !partial_i && !stale_i |-> (hit_o == (sva_pat_exp || sva_nth_exp)))
  `OT_ASSERT(a_partial_hit_exact,
             partial_i && !full_i && !stale_i |-> (hit_o == cfg_i.trig_partial_en))
`endif

endmodule
