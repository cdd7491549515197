// Test-plan cover points across units, observed on the top's own signals;
// bound into odeon_trig in a coverage build.
module odeon_trig_cover
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned ACC_W = AccWDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic cfg_apply_i,
    input logic adopt_some,  // some channel adopts in this cycle
    input logic pend_other,  // some channel's flag stays set (a frame in progress)
    input cap_state_e cap_state,
    input logic ring_filled,  // retained records plus one fill the memory ring
    input logic arm_start,
    input logic stored,
    input uart_rec_t push_rec,
    input logic [TsW-1:0] ts,
    input logic done_o,
    input logic wrap_o,
    input logic w_beat,  // a W beat is accepted
    input logic [AxiAddrW-4:0] ring_beats,  // memory ring size in records
    input logic [PostCountW-1:0] post_count,
    input logic counting,  // the trigger record is in, the count runs
    input logic ring_drop,
    input logic ring_lost  // the record written carries lost
);

  localparam int unsigned BeatCountW = AxiAddrW + 1;
  localparam logic [TsW-1:0] TsMax = '1;

  logic                  done_prev_q;
  logic [BeatCountW-1:0] beats_q;  // W beats since the arm, saturating
  logic                  ts_wrapped_q;  // the time base wrapped since the arm
  logic                  done_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_prev_q  <= 1'b0;
      beats_q      <= '0;
      ts_wrapped_q <= 1'b0;
    end else begin
      done_prev_q <= done_o;
      if (arm_start) begin
        beats_q      <= '0;
        ts_wrapped_q <= 1'b0;
      end else begin
        if (w_beat && beats_q != '1) begin
          beats_q <= beats_q + 1'b1;
        end
        if (ts == TsMax) begin
          ts_wrapped_q <= 1'b1;
        end
      end
    end
  end
  assign done_rise = done_o && !done_prev_q;

  // The cycle after an apply one channel adopts while another is in a frame.
  cp_cfg_apply_midframe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_apply_i ##1 (adopt_some && pend_other));
  // At the trigger the records retained before it and the trigger record
  // fill the memory ring, so it wraps in the first bursts after the trigger.
  cp_mem_wrap_at_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_state == CAP_PRETRIG ##1
                  (cap_state == CAP_TRIGGERED && ring_filled));
  // Records stored with the accumulator at its narrowest and widest.
  if (1) begin : g_acc_w32
    cp_acc_w_top :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ACC_W == 32);
  end
  if (1) begin : g_acc_w16
    cp_acc_w_top :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ACC_W == 16);
  end
  // The capture ends on its count with exactly the memory ring written, and
  // with more than the ring written.
  cp_post_count_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_rise && wrap_o && post_count != 0
                  && beats_q == BeatCountW'(ring_beats));
  cp_post_count_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_rise && wrap_o
                  && post_count > PostCountW'(ring_beats));
  // Full-buffer drops while the count runs, and the next stored record.
  if (1) begin : g_drop
    cp_post_count_drops :
    cover property (@(posedge clk_i) disable iff (!rst_ni) counting && ring_drop);
  end
  if (1) begin : g_lost
    cp_post_count_drops :
    cover property (@(posedge clk_i) disable iff (!rst_ni) counting && stored && ring_lost);
  end
  // Records of every channel of the default four on both sides of the time
  // base's wrap (one named block per channel: a generate loop would fold
  // the channels into one point).
  if (1) begin : g_ch0_before
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && !ts_wrapped_q
                    && push_rec.channel == ChW'(0) && push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch0_after
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ts_wrapped_q
                    && push_rec.channel == ChW'(0) && !push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch1_before
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && !ts_wrapped_q
                    && push_rec.channel == ChW'(1) && push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch1_after
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ts_wrapped_q
                    && push_rec.channel == ChW'(1) && !push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch2_before
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && !ts_wrapped_q
                    && push_rec.channel == ChW'(2) && push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch2_after
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ts_wrapped_q
                    && push_rec.channel == ChW'(2) && !push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch3_before
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && !ts_wrapped_q
                    && push_rec.channel == ChW'(3) && push_rec.ts[TsW-1]);
  end
  if (1) begin : g_ch3_after
    cp_ts_wrap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stored && ts_wrapped_q
                    && push_rec.channel == ChW'(3) && !push_rec.ts[TsW-1]);
  end

endmodule

bind odeon_trig odeon_trig_cover #(
    .ACC_W(ACC_W)
) u_cover (
    .*,
    .adopt_some(adopt != '0),
    .pend_other((pend & ~adopt) != '0),
    .cap_state(u_capture_path.cap_state),
    .stored(u_capture_path.stored),
    .ring_filled(u_capture_path.glb_cfg.ring_size[AxiAddrW-1:3] != '0
                 && 33'(u_capture_path.held) + 33'd1
                    >= {4'd0, u_capture_path.glb_cfg.ring_size[AxiAddrW-1:3]}),
    .w_beat(axi_req_o.w_valid && axi_rsp_i.w_ready),
    .ring_beats(u_capture_path.glb_cfg.ring_size[AxiAddrW-1:3]),
    .post_count(u_capture_path.glb_cfg.post_count),
    .counting(u_capture_path.u_capture_ctrl.draining && u_capture_path.u_capture_ctrl.trig_seen_q
              && !u_capture_path.u_capture_ctrl.stop_q && u_capture_path.glb_cfg.post_count != '0),
    .ring_drop(u_capture_path.u_rec_ring.drop),
    .ring_lost(u_capture_path.u_rec_ring.wr_rec.lost)
);
