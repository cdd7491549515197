// Formal wrapper for ot_axi_writer: the AXI4 write rules at the ports (AW and
// W stable while stalled, WLAST on exactly the last beat, no burst across
// 4 KB or the ring end, no new AW after a slave error, at most
// MAX_OUTSTANDING bursts open), reads only of available buffer entries, and
// the trigger address's valid flag (set only by the OKAY response that
// commits the trigger beat's burst, never after a lost trigger record).

module fv_ot_axi_writer
  import ot_pkg::*;
#(
    parameter int unsigned BURST_LEN = 4,
    parameter int unsigned MAX_OUTSTANDING = 2,
    parameter int unsigned PTR_W = 4
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         start_i,
    input logic     [     AxiAddrW-1:0] ring_base_i,
    input logic     [     AxiAddrW-1:0] ring_size_i,
    input logic     [FlushTimeoutW-1:0] flush_timeout_i,
    input logic                         drain_i,
    input logic                         flush_i,
    input logic     [        PTR_W-1:0] avail_i,
    input logic     [         RecW-1:0] rd_data_i,
    input axi_rsp_t                     axi_rsp_i,
    input logic                         trig_lost_i
);

  localparam int unsigned BeatShift = 3;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned CntW = $clog2(MAX_OUTSTANDING + 2) + 1;
  localparam int unsigned TrackDepth = MAX_OUTSTANDING + 1;
  localparam logic [PTR_W-1:0] BufferDepth = PTR_W'(2 ** (PTR_W - 1));

  logic                    rd_en_o;
  logic                    commit_o;
  logic     [   PTR_W-1:0] commit_len_o;
  axi_req_t                axi_req_o;
  logic     [AxiAddrW-1:0] wr_ptr_o;
  logic                    bus_err_o;
  logic                    wrap_o;
  logic                    idle_o;
  logic     [AxiAddrW-1:0] trig_addr_o;
  logic                    trig_addr_valid_o;

  ot_axi_writer #(
      .BURST_LEN      (BURST_LEN),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .PTR_W          (PTR_W)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .ring_base_i      (ring_base_i),
      .ring_size_i      (ring_size_i),
      .flush_timeout_i  (flush_timeout_i),
      .drain_i          (drain_i),
      .flush_i          (flush_i),
      .avail_i          (avail_i),
      .rd_data_i        (rd_data_i),
      .axi_rsp_i        (axi_rsp_i),
      .trig_lost_i      (trig_lost_i),
      .rd_en_o          (rd_en_o),
      .commit_o         (commit_o),
      .commit_len_o     (commit_len_o),
      .axi_req_o        (axi_req_o),
      .wr_ptr_o         (wr_ptr_o),
      .bus_err_o        (bus_err_o),
      .wrap_o           (wrap_o),
      .idle_o           (idle_o),
      .trig_addr_o      (trig_addr_o),
      .trig_addr_valid_o(trig_addr_valid_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ port events
  // Registered copies of the last cycle.
  logic aw_stall_q;
  axi_aw_t aw_prev_q;
  logic w_stall_q;
  axi_w_t w_prev_q;
  logic bus_err_prev_q;
  logic [AxiAddrW-1:0] wr_ptr_prev_q;
  logic aw_new;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [AxiLenW:0] aw_beats;
  logic [AxiAddrW-1:0] base_aligned;
  logic [AxiAddrW-1:0] size_aligned;

  assign aw_new = axi_req_o.aw_valid && !aw_stall_q;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign aw_beats = (AxiLenW + 1)'(axi_req_o.aw.len) + 1'b1;
  assign base_aligned = {ring_base_i[AxiAddrW-1:BeatShift], BeatShift'(0)};
  assign size_aligned = {ring_size_i[AxiAddrW-1:BeatShift], BeatShift'(0)};

  // Reference counts: bursts presented and not answered; AW handshakes and
  // last-beat handshakes not yet answered; the slave error seen since arm.
  logic [CntW-1:0] open_q;
  logic [CntW-1:0] aw_done_q;
  logic [CntW-1:0] w_done_q;
  logic            err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q     <= 1'b0;
      aw_prev_q      <= '0;
      w_stall_q      <= 1'b0;
      w_prev_q       <= '0;
      bus_err_prev_q <= 1'b0;
      wr_ptr_prev_q  <= '0;
      open_q         <= '0;
      aw_done_q      <= '0;
      w_done_q       <= '0;
      err_seen_q     <= 1'b0;
    end else begin
      aw_stall_q     <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
      aw_prev_q      <= axi_req_o.aw;
      w_stall_q      <= axi_req_o.w_valid && !axi_rsp_i.w_ready;
      w_prev_q       <= axi_req_o.w;
      bus_err_prev_q <= bus_err_o;
      wr_ptr_prev_q  <= wr_ptr_o;
      open_q         <= open_q + CntW'(aw_new) - CntW'(b_fire);
      aw_done_q      <= aw_done_q + CntW'(aw_fire) - CntW'(b_fire);
      w_done_q       <= w_done_q + CntW'(w_fire && axi_req_o.w.last) - CntW'(b_fire);
      if (start_i) begin
        err_seen_q <= 1'b0;
      end else if (b_fire && axi_rsp_i.b_resp[1]) begin
        err_seen_q <= 1'b1;
      end
    end
  end

  // Lengths of presented bursts whose last beat has not been accepted, oldest
  // at 0, and the beats accepted in the oldest.
  logic [AxiLenW:0] trk_len_q  [TrackDepth];
  logic [AxiLenW:0] trk_len_d  [TrackDepth];
  logic [ CntW-1:0] trk_cnt_q;
  logic [ CntW-1:0] trk_cnt_d;
  logic [AxiLenW:0] trk_beat_q;
  logic             last_due;

  assign last_due = (trk_beat_q + 1'b1) == trk_len_q[0];

  always_comb begin
    trk_len_d = trk_len_q;
    trk_cnt_d = trk_cnt_q;
    if (w_fire && (trk_cnt_q != '0) && last_due) begin
      for (int idx = 0; idx < TrackDepth - 1; idx++) begin
        trk_len_d[idx] = trk_len_q[idx+1];
      end
      trk_cnt_d = trk_cnt_q - 1'b1;
    end
    if (aw_new) begin
      for (int idx = 0; idx < TrackDepth; idx++) begin
        if (CntW'(idx) == trk_cnt_d) begin
          trk_len_d[idx] = aw_beats;
        end
      end
      trk_cnt_d = trk_cnt_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_len_q  <= '{default: '0};
      trk_cnt_q  <= '0;
      trk_beat_q <= '0;
    end else begin
      trk_len_q <= trk_len_d;
      trk_cnt_q <= trk_cnt_d;
      if (w_fire) begin
        trk_beat_q <= last_due ? '0 : trk_beat_q + 1'b1;
      end
    end
  end

  // Trigger beat reference, from the ports: the first W beat of the capture
  // with the record's trigger bit, or a lost trigger record reported before
  // it; the responses still to come up to and including that beat's burst
  // (responses come in order, one per burst, after its last beat); and the
  // response that commits that burst (OKAY or EXOKAY, no error earlier in the
  // capture). A flagged beat in the cycle of trig_lost_i is the trigger beat.
  logic            ref_found_q;
  logic            ref_lost_q;
  logic [CntW-1:0] ref_wait_q;
  logic            ref_trig_beat;
  logic            ref_commit;
  assign ref_trig_beat = w_fire && axi_req_o.w.data[RecTriggerBit] && !ref_found_q;
  assign ref_commit = b_fire && (ref_wait_q == CntW'(1)) && !axi_rsp_i.b_resp[1] && !err_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_found_q <= 1'b0;
      ref_lost_q  <= 1'b0;
      ref_wait_q  <= '0;
    end else if (start_i) begin
      ref_found_q <= 1'b0;
      ref_lost_q  <= 1'b0;
      ref_wait_q  <= '0;
    end else begin
      if (ref_trig_beat) begin
        ref_found_q <= 1'b1;
        // Bursts complete on W and not answered, less this cycle's answer,
        // and the trigger beat's own burst.
        ref_wait_q  <= w_done_q - CntW'(b_fire) + CntW'(1);
      end else begin
        if (trig_lost_i && !ref_found_q) begin
          ref_found_q <= 1'b1;
          ref_lost_q  <= 1'b1;
        end
        if (b_fire && (ref_wait_q != '0)) begin
          ref_wait_q <= ref_wait_q - CntW'(1);
        end
      end
    end
  end

  // ------------------------------------------------------------ environment
  logic [        PTR_W-1:0] avail_prev_q;
  logic                     rd_en_prev_q;
  logic                     start_prev_q;
  logic [     AxiAddrW-1:0] base_prev_q;
  logic [     AxiAddrW-1:0] size_prev_q;
  logic [FlushTimeoutW-1:0] timeout_prev_q;
  logic                     armed_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      avail_prev_q   <= '0;
      rd_en_prev_q   <= 1'b0;
      start_prev_q   <= 1'b0;
      base_prev_q    <= '0;
      size_prev_q    <= '0;
      timeout_prev_q <= '0;
    end else begin
      armed_q        <= armed_q || start_i;
      avail_prev_q   <= avail_i;
      rd_en_prev_q   <= rd_en_o;
      start_prev_q   <= start_i;
      base_prev_q    <= ring_base_i;
      size_prev_q    <= ring_size_i;
      timeout_prev_q <= flush_timeout_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The controller arms only in IDLE or HALTED (not draining) with the
      // writer idle, and FLUSH is one of the draining states.
      if (start_i) begin
        assume (idle_o && !drain_i);
      end
      if (flush_i) begin
        assume (drain_i);
      end
      // Until the first arm the controller is in IDLE and passes its reset
      // settings.
      if (!armed_q && !start_i) begin
        assume (!drain_i);
        assume ((ring_base_i == '0) && (ring_size_i == '0) && (flush_timeout_i == '0));
      end
      // The global settings are latched at the arm: the ring base passes
      // through in the arm cycle, so it changes only in a start cycle; the
      // ring size and flush timeout are the latched copy, which changes only
      // in the cycle after a start. Outside the start cycle (new base, old
      // size) the ring must not pass 2^32 (section 2.2).
      if (!start_i) begin
        assume (ring_base_i == base_prev_q);
      end
      if (!start_prev_q) begin
        assume (ring_size_i == size_prev_q);
        assume (flush_timeout_i == timeout_prev_q);
      end
      if (!start_i) begin
        assume ((AxiAddrW + 1)'(base_aligned) + (AxiAddrW + 1)'(size_aligned) <= ((AxiAddrW + 1)'(1)
                << AxiAddrW));
      end
      // The buffer's count: at most its depth, lowered only by the writer's
      // reads (one per read) or by the clear at an arm; pushes raise it.
      assume (avail_i <= BufferDepth);
      if (!start_prev_q) begin
        assume ((PTR_W + 1)'(avail_i) + (PTR_W + 1)'(rd_en_prev_q) >= (PTR_W + 1)'(avail_prev_q));
      end
      // The slave answers only bursts whose address and last beat it has
      // taken (AXI4: BVALID after both handshakes); one ID, in order.
      if (axi_rsp_i.b_valid) begin
        assume ((aw_done_q != '0) && (w_done_q != '0));
      end
    end
  end

  // ------------------------------------------------------------ properties
  // Byte offsets one past a presented burst: in its 4 KB page, in the ring.
  logic [                  12:0] page_end;
  logic [            AxiAddrW:0] ring_end;
  logic [AxiAddrW-BeatShift-1:0] size_beats;
  assign page_end = 13'(axi_req_o.aw.addr[11:0]) + (13'(aw_beats) << BeatShift);
  assign ring_end = (AxiAddrW + 1)'(axi_req_o.aw.addr - base_aligned)
                    + ((AxiAddrW + 1)'(aw_beats) << BeatShift);
  assign size_beats = ring_size_i[AxiAddrW-1:BeatShift];

  always_comb begin
    if (rst_ni) begin
      // AW and W hold VALID and payload while stalled.
      p_aw_stable : assert (!aw_stall_q || (axi_req_o.aw_valid && (axi_req_o.aw == aw_prev_q)));
      p_w_stable : assert (!w_stall_q || (axi_req_o.w_valid && (axi_req_o.w == w_prev_q)));
      // WLAST on exactly the last beat of each presented burst; no beat
      // before its burst's AW.
      p_w_last_exact : assert (!w_fire || ((trk_cnt_q != '0) && (axi_req_o.w.last == last_due)));
      p_w_has_burst : assert (!axi_req_o.w_valid || (trk_cnt_q != '0));
      // Burst shape: at most BURST_LEN beats, inside one 4 KB page and the
      // ring.
      p_aw_len_max : assert (!axi_req_o.aw_valid || (aw_beats <= (AxiLenW + 1)'(BURST_LEN)));
      p_aw_no_4k_cross : assert (!aw_new || (page_end <= 13'(AxiBoundaryBytes)));
      p_aw_in_ring : assert (!aw_new || (ring_end <= (AxiAddrW + 1)'(size_aligned)));
      // No new AW once a slave error has been answered, until the next arm.
      p_no_aw_after_err : assert (!err_seen_q || !aw_new);
      // At most MAX_OUTSTANDING bursts presented and not answered, and the
      // writer's own count likewise.
      p_open_max : assert (open_q <= CntW'(MAX_OUTSTANDING));
      p_out_cnt_max : assert (dut.out_cnt_q <= dut.OutstandingMax);
      // Buffer reads only of available entries.
      p_rd_en_avail : assert (!rd_en_o || (avail_i != '0));
      // An arm restarts an idle writer with nothing left to read or send.
      p_start_idle : assert (!start_i || ((dut.unread_q == '0) && !axi_req_o.w_valid));
      // After a slave error the write pointer stays frozen.
      p_wr_ptr_frozen : assert (!(bus_err_prev_q && bus_err_o) || (wr_ptr_o == wr_ptr_prev_q));
      // Lemmas behind p_aw_in_ring, proved with it: a valid limit register
      // equals the limit of its sources; the next address is the ring offset
      // implied by the beats left; a presented burst is the one issued in the
      // cycle before, counted by the writer and inside the ring.
      h_limit_current : assert (start_i || !dut.limit_valid_q || (dut.limit_q == dut.limit_d));
      h_ring_left_le_size : assert (start_i || dut.fresh_q || (dut.ring_left_q <= size_beats));
      h_next_addr_offset :
      assert (start_i || dut.fresh_q || (dut.next_addr_q == (base_aligned + (AxiAddrW'(
          size_beats - dut.ring_left_q) << BeatShift))));
      h_aw_new_after_issue : assert (aw_new == dut.upd_q);
      h_open_counts : assert ((open_q + CntW'(dut.upd_q)) == CntW'(dut.out_cnt_q));
      h_aw_done_counts : assert ((aw_done_q + CntW'(axi_req_o.aw_valid && !aw_new)) == open_q);
      h_aw_open : assert (!axi_req_o.aw_valid || (dut.out_cnt_q != '0));
      h_aw_in_ring : assert (!axi_req_o.aw_valid || (ring_end <= (AxiAddrW + 1)'(size_aligned)));
    end
  end

  // trig_addr_valid_o rises only in the cycle after the response that commits
  // the trigger beat's burst, and does rise then; it never sets in a capture
  // whose trigger record was reported lost before any flagged beat.
  logic trig_valid_prev_q;
  logic ref_commit_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_valid_prev_q <= 1'b0;
      ref_commit_q      <= 1'b0;
    end else begin
      trig_valid_prev_q <= trig_addr_valid_o;
      ref_commit_q      <= ref_commit && !start_i;
    end
  end
  always_comb begin
    if (rst_ni) begin
      p_trig_valid_rise : assert (trig_valid_prev_q || !trig_addr_valid_o || ref_commit_q);
      p_trig_valid_on_commit : assert (!ref_commit_q || trig_addr_valid_o);
      p_trig_valid_not_lost : assert (!ref_lost_q || !trig_addr_valid_o);
    end
  end

  // Reachability: two bursts open, a burst cut at a 4 KB boundary, an error
  // answered with a burst still open, a trigger address made valid, and a
  // flagged beat after a lost trigger record.
  always_comb begin
    if (rst_ni) begin
      c_two_open : cover (open_q == CntW'(MAX_OUTSTANDING));
      c_split_4k :
      cover (aw_new && (aw_beats < (AxiLenW + 1)'(BURST_LEN)) && (page_end == 13'(
          AxiBoundaryBytes)));
      c_err_with_open : cover (err_seen_q && (open_q != '0));
      c_trig_valid : cover (trig_addr_valid_o && !trig_valid_prev_q);
      c_trig_lost_then_flag : cover (ref_lost_q && w_fire && axi_req_o.w.data[RecTriggerBit]);
    end
  end

endmodule
