// Test-plan cover points of the trigger matcher, observed on its own signals;
// bound into every ot_trig_match of a coverage build.
module ot_trig_match_cover
  import ot_pkg::*;
  import ot_uart_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input ch_cfg_t                 cfg_i,
    input logic                    clear_i,
    input logic                    strobe_i,
    input logic                    brk_i,
    input logic                    done_i,
    input logic                    done_good_i,
    input logic                    hit_o,
    input logic                    pattern_hit,
    input logic    [    DataW-1:0] width_mask,
    input logic    [HistDepth-1:0] hist_valid_q
);

  logic pat_hit;
  logic masked;
  logic frame_hit;
  logic strobe_hit_q;  // pattern hit at the strobe of a frame still in its second stop bit
  logic prev_hit_q;  // the previous completed frame was a pattern hit

  assign pat_hit = hit_o && pattern_hit;

  // Some compared pattern byte leaves a data bit out.
  always_comb begin
    masked = 1'b0;
    for (int i = 0; i < PatBytes; i++) begin
      if (i < int'(cfg_i.pat_len) && ((cfg_i.pat_mask[i] & width_mask) != width_mask)) begin
        masked = 1'b1;
      end
    end
  end

  assign frame_hit = strobe_i ? pat_hit : strobe_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_hit_q <= 1'b0;
      prev_hit_q   <= 1'b0;
    end else begin
      if (strobe_i) begin
        strobe_hit_q <= pat_hit;
      end
      if (clear_i) begin
        prev_hit_q <= 1'b0;
      end else if (done_i) begin
        prev_hit_q <= done_good_i && frame_hit;
      end
    end
  end

  if (1) begin : g_len1
    cp_match_len_1_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && cfg_i.pat_len == 3'd1);
  end
  if (1) begin : g_len2
    cp_match_len_1_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && cfg_i.pat_len == 3'd2);
  end
  if (1) begin : g_len3
    cp_match_len_1_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && cfg_i.pat_len == 3'd3);
  end
  if (1) begin : g_len4
    cp_match_len_1_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && cfg_i.pat_len >= 3'd4);
  end
  if (1) begin : g_masked
    cp_match_len_1_4 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && masked);
  end
  // Two frames in a row match a pattern of two bytes or more.
  cp_match_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pat_hit && prev_hit_q
                  && cfg_i.pat_len >= 3'd2);
  if (1) begin : g_by_error
    cp_match_clear :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && !done_good_i && !brk_i
                    && !clear_i && hist_valid_q != '0);
  end
  if (1) begin : g_by_break
    cp_match_clear :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_i && brk_i && !clear_i
                    && hist_valid_q != '0);
  end
  if (1) begin : g_by_adoption
    cp_match_clear :
    cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && hist_valid_q != '0);
  end

endmodule

bind ot_trig_match ot_trig_match_cover u_cover (.*);
