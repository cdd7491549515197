// Test-plan cover points of a receive channel's adoption, observed on its
// own signals; bound into every ot_channel of a coverage build.
module ot_channel_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic adopt,
    input logic adopt_change,
    input logic cfg_same,
    input logic rx_idle,
    input logic filt_line,
    input logic active_enable,   // the active copy enables the channel
    input logic adopt_enable,    // the adopted copy, after the clamp, enables it
    input logic pend_enable,     // the pending copy asks for the channel enabled
    input logic adopt_inc_zero,  // the adopted increment has no bit in the low ACC_W
    input logic above_acc_w,     // the pending increment has bits above ACC_W
    input logic start_now,       // the receiver detects a start in this cycle
    input logic hist_kept        // the matcher holds pattern history
);

  // An unchanged adoption in the cycle of a start does not hold the start.
  if (1) begin : g_unchanged
    cp_cfg_adopt_start_cycle :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt && cfg_same && start_now);
  end
  if (1) begin : g_history
    cp_cfg_unchanged_history :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt && cfg_same && hist_kept);
  end
  if (1) begin : g_above_acc_w
    cp_cfg_unchanged_history :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt && cfg_same && above_acc_w
                    && hist_kept);
  end
  cp_cfg_unchanged_midframe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopt && cfg_same && !rx_idle);
  if (1) begin : g_disable
    cp_cfg_disable_low_line :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_change && active_enable
                    && !adopt_enable && !filt_line);
  end
  if (1) begin : g_enable
    cp_cfg_disable_low_line :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_change && !active_enable
                    && adopt_enable && !filt_line);
  end
  cp_cfg_zero_inc_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_change && pend_enable
                  && adopt_inc_zero && !adopt_enable);

endmodule

bind ot_channel ot_channel_cover u_cover (
    .*,
    .active_enable (active_cfg_q.enable),
    .adopt_enable  (adopt_cfg.enable),
    .pend_enable   (pend_cfg_i.enable),
    .adopt_inc_zero(adopt_cfg.baud_inc == '0),
    .above_acc_w   ((pend_cfg_i.baud_inc & ~BaudIncUsed) != '0),
    .start_now     (u_uart_rx.start_detect),
    .hist_kept     (u_trig_match.hist_valid_q != '0)
);
