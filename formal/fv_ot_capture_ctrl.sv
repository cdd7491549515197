// Formal wrapper for ot_capture_ctrl: halt on a bus error, arm only with the
// writer idle and the controller stopped, legal states, trigger latency and
// the n-th event, the post-trigger count's stop and done, and the end of a
// flush after a disarm.

module fv_ot_capture_ctrl
  import ot_pkg::*;
#(
    parameter int unsigned N_CH = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                arm_i,
    input logic     [N_CH-1:0] hit_i,
    input glb_cfg_t            glb_cfg_i,
    input logic                wr_idle_i,
    input logic                ring_empty_i,
    input logic                bus_err_i,
    input logic     [N_CH-1:0] inflight_i,
    input logic                push_capt_i,
    input logic                stored_i,
    input logic                stored_trig_i,
    input logic                dropped_trig_i
);

  logic       [     TsW-1:0] ts_o;
  logic                      trig_o;
  cap_state_e                state_o;
  logic                      arm_start_o;
  logic                      ts_clear_o;
  glb_cfg_t                  glb_cfg_o;
  logic                      store_o;
  logic                      pretrig_o;
  logic                      drain_o;
  logic                      flush_o;
  logic                      busy_o;
  logic                      capture_o;
  logic                      fire_o;
  logic                      flush_capt_o;
  logic                      done_o;
  logic       [AxiAddrW-1:0] ring_base_o;
  logic                      trig_lost_o;

  ot_capture_ctrl #(
      .N_CH(N_CH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arm_i         (arm_i),
      .hit_i         (hit_i),
      .glb_cfg_i     (glb_cfg_i),
      .wr_idle_i     (wr_idle_i),
      .ring_empty_i  (ring_empty_i),
      .bus_err_i     (bus_err_i),
      .inflight_i    (inflight_i),
      .push_capt_i   (push_capt_i),
      .stored_i      (stored_i),
      .stored_trig_i (stored_trig_i),
      .dropped_trig_i(dropped_trig_i),
      .ts_o          (ts_o),
      .trig_o        (trig_o),
      .state_o       (state_o),
      .arm_start_o   (arm_start_o),
      .ts_clear_o    (ts_clear_o),
      .glb_cfg_o     (glb_cfg_o),
      .store_o       (store_o),
      .pretrig_o     (pretrig_o),
      .drain_o       (drain_o),
      .flush_o       (flush_o),
      .busy_o        (busy_o),
      .capture_o     (capture_o),
      .fire_o        (fire_o),
      .flush_capt_o  (flush_capt_o),
      .done_o        (done_o),
      .ring_base_o   (ring_base_o),
      .trig_lost_o   (trig_lost_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ environment
  // bus_err_i is the writer's sticky flag: the arm that enters PRETRIG clears
  // it, and no burst is issued before the trigger, so no error response can
  // set it in PRETRIG (the slave answers issued bursts only). The writer's
  // idle flag, the ring's empty and stored flags, the channels' inflight
  // flags and the packer's push_capt are free: the properties below hold for
  // any behaviour of them.
  always_comb begin
    if (rst_ni && pretrig_o) begin
      assume (!bus_err_i);
    end
  end

  // ------------------------------------------------------------ properties
  logic active;
  assign active = (state_o == CAP_PRETRIG) || (state_o == CAP_TRIGGERED) || (state_o == CAP_FLUSH);

  p_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((state_o == CAP_IDLE) || active || (
      state_o == CAP_HALTED)));
  // A bus error while capturing or flushing halts the controller.
  p_halt_on_bus_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!($past(
      bus_err_i
  ) && $past(
      active
  )) || (state_o == CAP_HALTED)));
  // An arm takes effect only with arm_i high, the writer idle and the
  // controller in IDLE or HALTED.
  p_arm_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!arm_start_o || (arm_i && wr_idle_i &&
      !active)));
  // A request pending when the controller halts is dropped.
  p_halt_drops_arm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(dut.halting) || !dut.arm_pend_q));
  // trig_o follows every firing event (the n-th trigger event of the capture
  // and each one after it) by one clock, and rises only then.
  p_trig_after_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(dut.firing_event) || trig_o));
  p_trig_rise_after_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(trig_o && !$past(
      trig_o
  )) || $past(
      dut.firing_event
  )));
  // fire never falls within a capture: once set it holds until an arm takes
  // effect.
  p_fire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(
      dut.fire_q && !arm_start_o
  ) || dut.fire_q));
  // Nothing is taken by the buffer once the post-trigger count has stopped
  // the capture: neither the capture-state store nor the flush's take of
  // captured frames.
  p_stop_stores_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dut.stop_q || (!store_o && !flush_capt_o)
      ));
  // done_o only after the count stopped the capture, in IDLE.
  p_done_after_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!done_o || (dut.stop_q && (state_o ==
      CAP_IDLE))));
  // A flush that was not stopped by the count, with a memory ring, ends only
  // after a cycle with no captured frame in flight (no channel's inflight, no
  // push_capt).
  logic flush_open_q;
  logic in_flight_q;
  logic flush_ended;
  logic ring_on;
  logic in_flight;
  assign ring_on   = glb_cfg_o.ring_size[AxiAddrW-1:3] != '0;
  assign in_flight = (inflight_i != '0) || push_capt_i;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_open_q <= 1'b0;
      in_flight_q  <= 1'b0;
    end else begin
      flush_open_q <= (state_o == CAP_FLUSH) && !dut.stop_q && ring_on;
      in_flight_q  <= in_flight;
    end
  end
  assign flush_ended = flush_open_q && (state_o == CAP_IDLE);
  p_flush_end_no_inflight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!flush_ended || !in_flight_q));

  // Reachability: a halt from a capture, and a re-arm out of HALTED.
  c_halt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((state_o == CAP_HALTED) && $past(
      state_o == CAP_FLUSH
  )));
  c_rearm_after_halt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (arm_start_o && (state_o == CAP_HALTED)));
  // Reachability of the new rules: an event that does not fire (trig_count
  // above 1), a capture stopped by its count and ended with done_o, and a
  // flush after a disarm that ends with no frame in flight.
  c_event_not_firing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (dut.trig_event && !dut.fire_q));
  c_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (done_o && !$past(done_o)));
  c_flush_end_after_disarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (flush_ended));

endmodule
