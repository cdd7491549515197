// Formal wrapper for ot_channel: the active configuration changes only when
// the receiver is at an idle point (HUNT, BREAK_WAIT or LINE_WAIT), and an
// adoption of unchanged settings never clears the trigger history.

module fv_ot_channel
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned OVERSAMPLE = 8,
    parameter int unsigned ACC_W = 16
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              rx_i,
    input ch_cfg_t           pend_cfg_i,
    input logic              pend_i,
    input logic    [TsW-1:0] ts_i,
    input logic              ts_clear_i,
    input logic              capture_i,
    input logic              fire_i,
    input logic              frame_ready_i
);

  logic   adopt_o;
  logic   hit_o;
  logic   inflight_o;
  logic   frame_valid_o;
  frame_t frame_o;

  // The pending copy and flag, the time base, the controller's capture and
  // fire and the packer's grant are free: the shadow may replace the pending
  // copy at any time (the latest apply wins), so no assumption on them is
  // needed.
  ot_channel #(
      .OVERSAMPLE(OVERSAMPLE),
      .ACC_W     (ACC_W)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rx_i         (rx_i),
      .pend_cfg_i   (pend_cfg_i),
      .pend_i       (pend_i),
      .ts_i         (ts_i),
      .ts_clear_i   (ts_clear_i),
      .capture_i    (capture_i),
      .fire_i       (fire_i),
      .frame_ready_i(frame_ready_i),
      .adopt_o      (adopt_o),
      .hit_o        (hit_o),
      .inflight_o   (inflight_o),
      .frame_valid_o(frame_valid_o),
      .frame_o      (frame_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // The specification's idle point: no frame in progress. The state codes
  // are the receiver's own enum constants.
  localparam logic [2:0] RxHunt = dut.u_uart_rx.RX_HUNT;
  localparam logic [2:0] RxBreakWait = dut.u_uart_rx.RX_BREAK_WAIT;
  localparam logic [2:0] RxLineWait = dut.u_uart_rx.RX_LINE_WAIT;
  logic idle_point;
  assign idle_point = (dut.u_uart_rx.state_q == RxHunt) || (dut.u_uart_rx.state_q == RxBreakWait)
                      || (dut.u_uart_rx.state_q == RxLineWait);

  // The active copy changes only at the end of a cycle at an idle point.
  p_active_change_at_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((dut.active_cfg_q == $past(
      dut.active_cfg_q
  )) || $past(
      idle_point
  )));
  // Its parts, as asserted in the RTL: the copy changes only on an adoption,
  // an adoption that changes the settings (the receiver's adopt_i, the
  // matcher's clear_i) needs the pending flag and the receiver's idle flag,
  // and that flag is set only at an idle point.
  p_active_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((dut.active_cfg_q == $past(
      dut.active_cfg_q
  )) || $past(
      adopt_o
  )));
  p_adopt_at_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(dut.u_uart_rx.adopt_i ||
      dut.u_trig_match.clear_i) || (pend_i && dut.rx_idle)));
  p_idle_flag_at_idle_point :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dut.rx_idle || idle_point));

  // An adoption of unchanged settings never clears the trigger history: the
  // active copy always changes at the end of a cycle with the matcher's clear
  // (out of reset), so the clear comes only with settings that differ.
  p_clear_only_on_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(
      rst_ni && dut.u_trig_match.clear_i
  ) || (dut.active_cfg_q != $past(
      dut.active_cfg_q
  ))));

  // Reachability: an adoption happens, and a frame is in progress with a
  // request pending; an unchanged adoption in a frame, and an adoption in
  // BREAK_WAIT or LINE_WAIT.
  c_adopt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (adopt_o));
  c_pending_in_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pend_i && !idle_point));
  c_adopt_same_in_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (adopt_o && !idle_point));
  c_adopt_in_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (dut.u_uart_rx.adopt_i && (
      dut.u_uart_rx.state_q != RxHunt)));

endmodule
