// Per-channel trigger matcher: history of the last good frames, masked
// pattern compare registered when the data bits are complete, and the
// strobe-cycle hit that combines it with the line-error triggers.
`include "ot_assert.svh"

module ot_trig_match
  import ot_pkg::*;
  import ot_uart_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // The matcher reads only the pattern, width and trigger-enable fields of
    // the channel settings; the rest belong to the receiver.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                clear_i,
    input  logic                data_done_i,
    input  logic    [DataW-1:0] data_i,
    input  logic                strobe_i,
    input  logic                par_err_i,
    input  logic                framing_i,
    input  logic                brk_i,
    input  logic                done_i,
    input  logic                done_good_i,
    output logic                hit_o
);

  localparam int unsigned PatLenW = $bits(cfg_i.pat_len);
  localparam int unsigned PatLenCodes = 2 ** PatLenW;
  localparam int unsigned DataBitsW = $bits(cfg_i.data_bits);
  // Candidate 0 is the current frame, candidate k (k >= 1) is history entry
  // k-1, i.e. the frame k places back.
  localparam int unsigned NumCand = HistDepth + 1;

  logic [  HistDepth-1:0][DataW-1:0] hist_data_q;
  logic [  HistDepth-1:0]            hist_valid_q;
  logic                              pat_match_q;

  logic [    NumCand-1:0][DataW-1:0] cand_data;
  logic [    NumCand-1:0]            cand_valid;
  logic [      DataW-1:0]            width_mask;
  logic [PatLenCodes-1:0]            len_match;
  logic                              pat_match_d;
  logic                              shift_in;
  logic                              hist_clear;
  logic                              pattern_hit;
  logic                              error_hit;

  // ------------------------------------------------------------- history
  assign shift_in   = done_i && done_good_i;
  assign hist_clear = clear_i || (done_i && !done_good_i);

  // Entry data moves on every good frame; the valid bits alone decide
  // whether an entry takes part in a compare, so a clear touches only them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_data_q <= '0;
    end else if (shift_in) begin
      hist_data_q <= {hist_data_q[HistDepth-2:0], data_i};
    end
  end

  // A change of settings clears the history so that the new pattern never
  // sees frames received under the old settings. The channel changes its
  // settings only between frames; should a clear meet a completing frame,
  // the clear wins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
    end else if (hist_clear) begin
      hist_valid_q <= '0;
    end else if (shift_in) begin
      hist_valid_q <= {hist_valid_q[HistDepth-2:0], 1'b1};
    end
  end

  // ------------------------------------------------------------- compare
  always_comb begin
    width_mask = '0;
    for (int i = 0; i < DataW; i++) begin
      width_mask[i] = DataBitsW'(i) < cfg_i.data_bits;
    end
  end

  always_comb begin
    cand_data[0]  = data_i;
    cand_valid[0] = 1'b1;
    for (int k = 1; k < NumCand; k++) begin
      cand_data[k]  = hist_data_q[k-1];
      cand_valid[k] = hist_valid_q[k-1];
    end
  end

  // One result per pattern length, selected by pat_len afterwards; pattern
  // byte i meets the frame len-1-i places back so the last byte meets the
  // current frame. Codes above PatBytes read as PatBytes.
  always_comb begin
    len_match = '0;
    for (int len = 1; len <= PatBytes; len++) begin
      len_match[len] = 1'b1;
      for (int i = 0; i < len; i++) begin
        len_match[len] = len_match[len] && cand_valid[len-1-i] &&
            (((cand_data[len-1-i] ^ cfg_i.pat_byte[i]) & cfg_i.pat_mask[i] & width_mask) == '0);
      end
    end
    for (int len = PatBytes + 1; len < PatLenCodes; len++) begin
      len_match[len] = len_match[PatBytes];
    end
  end

  assign pat_match_d = len_match[cfg_i.pat_len];

  // The compare is taken once per frame when its data bits are complete, at
  // least one bit time before the stop strobe, so the strobe cycle only adds
  // the stop-sample classification. The result belongs to that frame alone
  // and is dropped when the frame completes or the settings change; nothing
  // else touches it, so an apply that leaves the settings as they are keeps
  // a compare in flight.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pat_match_q <= 1'b0;
    end else if (data_done_i) begin
      pat_match_q <= pat_match_d;
    end else if (done_i || clear_i) begin
      pat_match_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------ hit
  // Kept a few gates deep: every term is a flop here or in the receiver.
  assign pattern_hit = pat_match_q && !par_err_i && !framing_i && !brk_i;
  assign error_hit = (cfg_i.trig_parity_en && par_err_i) ||
      (cfg_i.trig_framing_en && framing_i) || (cfg_i.trig_break_en && brk_i);
  assign hit_o = strobe_i && (pattern_hit || error_hit);

`ifndef SYNTHESIS
  `OT_ASSERT(a_hit_only_with_strobe, hit_o |-> strobe_i)
  // Valid bits fill from h0 upwards and clear together.
  `OT_ASSERT(a_hist_valid_contiguous, ((hist_valid_q >> 1) & ~hist_valid_q) == '0)
  `OT_ASSERT(a_hist_cleared, hist_clear |=> hist_valid_q == '0)
  `OT_ASSERT(a_hist_shift, shift_in && !clear_i |=> hist_valid_q[0])
  `OT_ASSERT(a_hist_data, shift_in |=> hist_data_q[0] == $past(data_i))
  `OT_ASSERT(a_hist_hold, !hist_clear && !shift_in |=> hist_valid_q == $past(hist_valid_q)
                          && hist_data_q == $past(hist_data_q))
  `OT_ASSERT(a_no_pattern_len_zero, data_done_i && cfg_i.pat_len == '0 |=> !pat_match_q)
  // Without a clear or a completing frame the history and the registered
  // compare stay as they are (the second form is one Boolean expression).
  `OT_ASSERT(a_hist_kept, !clear_i && !done_i |=> $stable({hist_valid_q, hist_data_q}))
  `OT_ASSERT(a_match_kept, !clear_i && !done_i && !data_done_i |=> $stable(pat_match_q))
  `OT_ASSERT(a_match_cleared, clear_i && !data_done_i |=> !pat_match_q)
`endif

endmodule
