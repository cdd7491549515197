// Test-plan cover points of the capture controller, observed on its own
// signals; bound into every ot_capture_ctrl of a coverage build.
module ot_capture_ctrl_cover
  import ot_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input cap_state_e                  state_q,
    input cap_state_e                  state_d,
    input logic                        arm_i,
    input logic                        arm_prev_q,
    input logic                        arm_req,
    input logic                        arm_start,
    input logic                        halting,
    input logic                        ring_off,
    input logic                        ring_empty_i,
    input logic                        wr_idle_i,
    input logic                        stored_i,
    input logic                        firing_event,
    input logic       [TrigCountW-1:0] trig_count,
    input logic       [PostCountW-1:0] post_count,
    input logic                        trig_seen_q,
    input logic                        count_done,
    input logic                        stop_q,
    input logic                        done_q,
    input logic                        done_d,
    input logic                        in_flight,
    input logic                        flush_end
);

  logic dropped_q;  // an arm request was dropped at a halt and no arm took effect since
  logic to_triggered;
  logic flush_to_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (arm_start) begin
      dropped_q <= 1'b0;
    end else if (halting && arm_req) begin
      dropped_q <= 1'b1;
    end
  end

  assign to_triggered  = state_q == CAP_PRETRIG && firing_event;
  assign flush_to_idle = state_q == CAP_FLUSH && state_d == CAP_IDLE;

  cp_halt_drops_arm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_start && state_q == CAP_HALTED
                  && dropped_q);
  // A flush with records in the buffer and no memory ring ends.
  cp_flush_no_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_to_idle && ring_off
                  && !ring_empty_i);

  // The firing event moves the capture to TRIGGERED, for each count.
  if (1) begin : g_count0
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 0);
  end
  if (1) begin : g_count1
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 1);
  end
  if (1) begin : g_count2
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 2);
  end
  if (1) begin : g_count3
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 3);
  end
  if (1) begin : g_count300
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 300);
  end
  if (1) begin : g_count65535
    cp_trig_nth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) to_triggered && trig_count == 65535);
  end

  // The post-trigger count completes in TRIGGERED and in a flush after a
  // disarm; done is set at the flush end, held while arm_i stays high and
  // cleared by the next arm.
  if (1) begin : g_in_triggered
    cp_post_count_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) count_done && state_q == CAP_TRIGGERED);
  end
  if (1) begin : g_in_flush
    cp_post_count_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) count_done && state_q == CAP_FLUSH);
  end
  if (1) begin : g_done_set
    cp_post_count_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_d && !done_q);
  end
  if (1) begin : g_done_held
    cp_post_count_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_q && arm_i && arm_prev_q);
  end
  if (1) begin : g_done_cleared
    cp_post_count_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_q && arm_start);
  end
  // No limit: records after the trigger record are stored, never counted
  // out; a count of one ends on the first.
  if (1) begin : g_zero
    cp_post_count_0_1 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == CAP_TRIGGERED
                    && trig_seen_q && stored_i && post_count == 0);
  end
  if (1) begin : g_one
    cp_post_count_0_1 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) count_done && post_count == 1);
  end
  // A flush after a disarm with the count not reached ends without done.
  cp_post_count_disarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_to_idle && !stop_q
                  && post_count != 0 && !ring_off);
  // The flush waits for a captured frame still on its way; after the count
  // it ends with one on its way.
  if (1) begin : g_waits
    cp_flush_waits_in_flight :
    cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == CAP_FLUSH && !stop_q
                    && !ring_off && wr_idle_i && ring_empty_i && in_flight);
  end
  if (1) begin : g_after_count
    cp_flush_waits_in_flight :
    cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == CAP_FLUSH && stop_q
                    && flush_end && in_flight);
  end
  // Captured frames are on their way when the count completes.
  cp_capt_count_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_done && in_flight);

endmodule

bind ot_capture_ctrl ot_capture_ctrl_cover u_cover (
    .*,
    .trig_count(glb_cfg_q.trig_count),
    .post_count(glb_cfg_q.post_count)
);
