// Capture controller: arm request from the arm_i rising edge, capture state
// machine, the shared 40-bit time base, the n-th-event trigger count, the
// registered trigger output and the post-trigger record count.
`include "ot_assert.svh"

module ot_capture_ctrl
  import ot_pkg::*;
#(
    parameter int unsigned N_CH = NHitDefault
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      arm_i,
    input  logic       [    N_CH-1:0] hit_i,
    input  glb_cfg_t                  glb_cfg_i,
    input  logic                      wr_idle_i,
    input  logic                      ring_empty_i,
    input  logic                      bus_err_i,
    input  logic       [    N_CH-1:0] inflight_i,
    input  logic                      push_capt_i,
    input  logic                      stored_i,
    input  logic                      stored_trig_i,
    input  logic                      dropped_trig_i,
    output logic       [     TsW-1:0] ts_o,
    output logic                      trig_o,
    output cap_state_e                state_o,
    output logic                      arm_start_o,
    output logic                      ts_clear_o,
    output glb_cfg_t                  glb_cfg_o,
    output logic                      store_o,
    output logic                      pretrig_o,
    output logic                      drain_o,
    output logic                      flush_o,
    output logic                      busy_o,
    output logic                      capture_o,
    output logic                      fire_o,
    output logic                      flush_capt_o,
    output logic                      done_o,
    output logic       [AxiAddrW-1:0] ring_base_o,
    output logic                      trig_lost_o
);

  localparam logic [TrigCountW-1:0] TrigCountOne = TrigCountW'(1);
  localparam logic [PostCountW-1:0] PostCountOne = 1;

  cap_state_e                     state_q;
  cap_state_e                     state_d;
  logic                           arm_prev_q;
  logic                           arm_pend_q;
  logic                           arm_pend_d;
  logic       [          TsW-1:0] ts_q;
  logic                           trig_q;
  logic                           trig_d;
  glb_cfg_t                       glb_cfg_q;

  logic                           arm_req;
  logic                           arm_start;
  logic                           halting;
  logic                           ring_off;
  logic       [TsSyncLatency-1:0] clear_hist_q;
  logic                           ts_clear;
  logic                           arm_window;
  logic                           capturing;
  logic                           capture;
  logic                           trig_event;
  logic                           firing_event;

  // n-th event: events still to come before the firing one, and whether the
  // next event fires. Both are flops, so the strobe-cycle path into trig_q
  // is the same AND for every count.
  logic       [   TrigCountW-1:0] evt_left_q;
  logic       [   TrigCountW-1:0] evt_left_d;
  logic                           fire_q;
  logic                           fire_d;

  // End of a capture: the trigger record has been written, records still to
  // write after it, the count is complete, the flush after it has ended.
  logic                           trig_seen_q;
  logic                           trig_seen_d;
  logic       [   PostCountW-1:0] post_left_q;
  logic       [   PostCountW-1:0] post_left_d;
  logic                           stop_q;
  logic                           stop_d;
  logic                           done_q;
  logic                           done_d;
  logic                           draining;
  logic                           count_done;
  logic                           in_flight;
  logic                           flush_end;

  // ------------------------------------------------------------ arm request
  // A rising edge of arm_i requests an arm; the request stays pending while
  // arm_i stays high, so an arm raised during a flush or while bursts are
  // still in flight takes effect once the writer is idle. A bus error drops
  // a pending request: the host must see bus_err_o and re-arm on purpose.
  assign halting    = (state_d == CAP_HALTED) && (state_q != CAP_HALTED);
  assign arm_req    = arm_i && (!arm_prev_q || arm_pend_q);
  assign arm_window = ((state_q == CAP_IDLE) || (state_q == CAP_HALTED)) && wr_idle_i;
  assign arm_start  = arm_req && arm_window;
  assign arm_pend_d = arm_req && !arm_start && !halting;

  // With no memory ring (below one beat) nothing can ever be written, so a
  // flush ends as soon as the writer is idle and the buffer is discarded.
  assign ring_off   = glb_cfg_q.ring_size[AxiAddrW-1:$clog2(RecBytes)] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_prev_q <= 1'b0;
      arm_pend_q <= 1'b0;
    end else begin
      arm_prev_q <= arm_i;
      arm_pend_q <= arm_pend_d;
    end
  end

  // ---------------------------------------------------------------- trigger
  assign capturing    = (state_q == CAP_PRETRIG) || (state_q == CAP_TRIGGERED);
  assign capture      = capturing && arm_i;
  assign trig_event   = (|hit_i) && capture;
  assign firing_event = trig_event && fire_q;

  // The count is loaded from the configuration being latched at the arm;
  // 0 and 1 both mean the first event. Once set, fire holds to the next arm.
  always_comb begin
    evt_left_d = evt_left_q;
    fire_d     = fire_q;
    if (arm_start) begin
      fire_d = glb_cfg_i.trig_count <= TrigCountOne;
      if (fire_d) begin
        evt_left_d = '0;
      end else begin
        evt_left_d = glb_cfg_i.trig_count - TrigCountOne;
      end
    end else if (trig_event && !fire_q) begin
      evt_left_d = evt_left_q - 1'b1;
      fire_d     = evt_left_q == TrigCountOne;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_left_q <= '0;
      fire_q     <= 1'b0;
    end else begin
      evt_left_q <= evt_left_d;
      fire_q     <= fire_d;
    end
  end

  // The mode is the one latched at arm, so a configuration apply during a
  // capture cannot change the output's behaviour half-way.
  always_comb begin
    if (glb_cfg_q.trig_mode == TRIG_PULSE) begin
      trig_d = firing_event;
    end else begin
      trig_d = firing_event || (trig_q && arm_i);
    end
  end

  // ------------------------------------------------------ post-trigger count
  // The trigger record is the first one written with its trigger flag after
  // the trigger; the count runs on the records written after it, in the
  // flush after a disarm as well, so memory never holds more than the
  // pre-trigger records, the trigger record and post_count records.
  assign draining   = (state_q == CAP_TRIGGERED) || (state_q == CAP_FLUSH);
  assign count_done = draining && stored_i && trig_seen_q && (post_left_q == PostCountOne);

  always_comb begin
    trig_seen_d = trig_seen_q;
    post_left_d = post_left_q;
    stop_d      = stop_q;
    if (arm_start) begin
      trig_seen_d = 1'b0;
      post_left_d = glb_cfg_i.post_count;
      stop_d      = 1'b0;
    end else if (draining) begin
      // The trigger record is the first flagged record the buffer takes,
      // written or dropped, so a full buffer cannot leave the count waiting
      // for a record that will never be written.
      if (!trig_seen_q) begin
        trig_seen_d = stored_trig_i || dropped_trig_i;
      end else if (stored_i && (post_left_q != '0)) begin
        post_left_d = post_left_q - 1'b1;
      end
      if (count_done) begin
        stop_d = 1'b1;
      end
    end
  end

  // A captured frame is on its way while a channel still holds it or the
  // packer pushes it in this cycle; the buffer has not counted it yet.
  assign in_flight = (|inflight_i) || push_capt_i;
  // Without a memory ring the buffer never drains and is discarded; after
  // the count nothing more is taken, so frames in flight are not waited for.
  assign flush_end = wr_idle_i && (ring_off || (ring_empty_i && (stop_q || !in_flight)));

  always_comb begin
    done_d = done_q;
    if (arm_start) begin
      done_d = 1'b0;
    end else if ((state_q == CAP_FLUSH) && (state_d == CAP_IDLE) && stop_q) begin
      done_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_seen_q <= 1'b0;
      post_left_q <= '0;
      stop_q      <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      trig_seen_q <= trig_seen_d;
      post_left_q <= post_left_d;
      stop_q      <= stop_d;
      done_q      <= done_d;
    end
  end

  // ---------------------------------------------------------- state machine
  always_comb begin
    state_d = state_q;
    case (state_q)
      CAP_IDLE: begin
        if (arm_start) begin
          state_d = CAP_PRETRIG;
        end
      end
      // No burst is issued before the trigger, so no bus error arrives here.
      CAP_PRETRIG: begin
        if (!arm_i) begin
          state_d = CAP_IDLE;
        end else if (firing_event) begin
          state_d = CAP_TRIGGERED;
        end
      end
      CAP_TRIGGERED: begin
        if (bus_err_i) begin
          state_d = CAP_HALTED;
        end else if (count_done || !arm_i) begin
          state_d = CAP_FLUSH;
        end
      end
      CAP_FLUSH: begin
        if (bus_err_i) begin
          state_d = CAP_HALTED;
        end else if (flush_end) begin
          state_d = CAP_IDLE;
        end
      end
      CAP_HALTED: begin
        if (arm_start) begin
          state_d = CAP_PRETRIG;
        end
      end
      default: begin
        state_d = CAP_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CAP_IDLE;
      trig_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      trig_q  <= trig_d;
    end
  end

  // ------------------------------------------------------ time base, config
  // Record timestamps count from the arm; the counter wraps at 2^40.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else if (arm_start) begin
      ts_q <= '0;
    end else begin
      ts_q <= ts_q + 1'b1;
    end
  end

  // The time base restarts over the arm cycle and the synchronizer's latency
  // after it: a start edge latched by a channel in that window was sampled on
  // rx_i before the new count began, so its frame belongs to no capture.
  // Nothing is stored in the window either, which drops a record granted by
  // the packer just before the arm.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_hist_q <= '0;
    end else begin
      clear_hist_q <= {clear_hist_q[TsSyncLatency-2:0], arm_start};
    end
  end

  assign ts_clear = arm_start || (clear_hist_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_cfg_q <= GlbCfgReset;
    end else if (arm_start) begin
      glb_cfg_q <= glb_cfg_i;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign ts_o         = ts_q;
  assign trig_o       = trig_q;
  assign state_o      = state_q;
  assign arm_start_o  = arm_start;
  assign ts_clear_o   = ts_clear;
  assign glb_cfg_o    = glb_cfg_q;
  // Only the ring base passes through in the arm cycle, so that the writer
  // restarts at the new base on the same edge; everything the writer's issue
  // decision reads is latched, which keeps arm_i off that path.
  assign ring_base_o  = arm_start ? glb_cfg_i.ring_base : glb_cfg_q.ring_base;
  // The arm cycle itself is never a capturing one (IDLE or HALTED), so only
  // the registered part of the clear window gates storing: arm_i stays off
  // the path into the buffer's write enable.
  assign store_o      = capturing && (clear_hist_q == '0);
  assign pretrig_o    = state_q == CAP_PRETRIG;
  assign drain_o      = draining;
  assign flush_o      = state_q == CAP_FLUSH;
  assign busy_o       = capturing || (state_q == CAP_FLUSH) || !wr_idle_i;
  assign capture_o    = capture;
  assign fire_o       = fire_q && capture;
  assign flush_capt_o = (state_q == CAP_FLUSH) && !stop_q;
  assign done_o       = done_q;
  // The trigger record was dropped: the writer must not take a later flagged
  // record for it.
  assign trig_lost_o  = draining && !trig_seen_q && dropped_trig_i;

`ifndef SYNTHESIS
  logic active;
  assign active = capturing || (state_q == CAP_FLUSH);

  `OT_ASSERT(a_state_legal,
             state_q inside {CAP_IDLE, CAP_PRETRIG, CAP_TRIGGERED, CAP_FLUSH, CAP_HALTED})
  `OT_ASSERT(a_arm_only_idle, arm_start_o |-> (arm_i && wr_idle_i && !active))
  `OT_ASSERT(a_ts_cleared_at_arm, ($past(rst_ni) && $past(arm_start_o)) |-> (ts_o == '0))
  `OT_ASSERT(a_ts_counts, ($past(rst_ni) && !$past(arm_start_o)) |-> (ts_o == $past(ts_o) + 1'b1))
  `OT_ASSERT(a_trig_while_armed, ($past(rst_ni) && trig_o) |-> $past(arm_i))
  `OT_ASSERT(a_trig_from_event, ($past(rst_ni) && trig_o && !$past(trig_o)) |-> ($past(|hit_i)
                                && $past(capturing) && $past(fire_q)))
  `OT_ASSERT(a_pulse_one_per_event, ($past(rst_ni)
                                    && trig_o && (glb_cfg_q.trig_mode == TRIG_PULSE) && !$past
                                    (arm_start_o)) |-> $past(firing_event))
  `OT_ASSERT(a_halt_on_bus_err, ($past(rst_ni) && $past(bus_err_i) && $past(active)
                                ) |-> (state_q == CAP_HALTED))
  `OT_ASSERT(a_pretrig_stores, pretrig_o && !ts_clear_o |-> store_o)
  `OT_ASSERT(a_no_store_in_clear, ts_clear_o |-> !store_o)
  // Trigger latency: trig_o rises the cycle after every firing event.
  `OT_ASSERT(a_trig_after_event, firing_event |=> trig_o)
  `OT_ASSERT(a_no_bus_err_pretrig, pretrig_o |-> !bus_err_i)
  `OT_ASSERT(a_halt_drops_arm, halting |=> !arm_pend_q)

  // n-th event: fire never falls within a capture, and an event that does
  // not fire counts down.
  `OT_ASSERT(a_fire_monotonic, fire_q && !arm_start |=> fire_q)
  `OT_ASSERT(a_fire_at_count, trig_event && !fire_q && (evt_left_q == TrigCountOne) |=> fire_q)
  `OT_ASSERT(a_evt_counts_down, trig_event && !fire_q && !arm_start |=> evt_left_q == $past
                                (evt_left_q) - 1'b1)
  `OT_ASSERT(a_no_fire_with_count_left, fire_q |-> evt_left_q == '0)
  `OT_ASSERT(a_triggered_fired, (state_q == CAP_TRIGGERED) |-> fire_q)
  // Post-trigger count: after it nothing is taken, done only after it, and a
  // flush after a disarm never ends with a captured frame in flight.
  `OT_ASSERT(a_stop_stores_nothing, stop_q |-> !store_o && !flush_capt_o)
  `OT_ASSERT(a_nothing_stored_after_stop, stop_q |-> !stored_i)
  `OT_ASSERT(a_done_after_count, done_q |-> stop_q)
  `OT_ASSERT(a_done_in_idle, done_q |-> state_q == CAP_IDLE)
  `OT_ASSERT(a_count_after_trig_record, stop_q |-> trig_seen_q)
  `OT_ASSERT(a_stop_has_limit, stop_q |-> (glb_cfg_q.post_count != '0))
  `OT_ASSERT(a_flush_end_nothing_in_flight,
             (state_q == CAP_FLUSH) && (state_d == CAP_IDLE) && !stop_q && !ring_off |-> !in_flight)
  `OT_ASSERT(a_post_left_bound, post_left_q <= glb_cfg_q.post_count)
  // trig_o rises only the cycle after a firing event, whatever the count.
  `OT_ASSERT(a_trig_rise_on_firing, ($past(rst_ni) && trig_o && !$past(trig_o)) |-> $past
                                    (firing_event))
`endif

endmodule
