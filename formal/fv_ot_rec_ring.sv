// Formal wrapper for ot_rec_ring: pointer bounds (no write when full, reads
// only of available entries), pre-trigger retention, and the push rule of the
// flush after a disarm.

module fv_ot_rec_ring
  import ot_pkg::*;
#(
    parameter  int unsigned PRE_DEPTH = 4,
    localparam int unsigned PTR_W     = $clog2(2 * PRE_DEPTH) + 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 store_i,
    input logic                 pretrig_i,
    input logic [PreDepthW-1:0] pre_depth_i,
    input logic                 push_i,
    input rec_t                 push_rec_i,
    input logic                 rd_en_i,
    input logic                 commit_i,
    input logic [    PTR_W-1:0] commit_len_i,
    input logic                 push_capt_i,
    input logic                 flush_capt_i
);

  localparam logic [PTR_W-1:0] RingDepthCount = PTR_W'(2 * PRE_DEPTH);

  logic [PTR_W-1:0] avail_o;
  logic [PTR_W-1:0] held_o;
  logic [ RecW-1:0] rd_data_o;
  logic             empty_o;
  logic             ovf_o;
  logic             stored_o;
  logic             stored_trig_o;
  logic             dropped_trig_o;

  ot_rec_ring #(
      .PRE_DEPTH(PRE_DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .store_i       (store_i),
      .pretrig_i     (pretrig_i),
      .pre_depth_i   (pre_depth_i),
      .push_i        (push_i),
      .push_rec_i    (push_rec_i),
      .rd_en_i       (rd_en_i),
      .commit_i      (commit_i),
      .commit_len_i  (commit_len_i),
      .push_capt_i   (push_capt_i),
      .flush_capt_i  (flush_capt_i),
      .avail_o       (avail_o),
      .held_o        (held_o),
      .rd_data_o     (rd_data_o),
      .empty_o       (empty_o),
      .ovf_o         (ovf_o),
      .stored_o      (stored_o),
      .stored_trig_o (stored_trig_o),
      .dropped_trig_o(dropped_trig_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ environment
  logic pretrig_prev_q;
  logic clear_prev_q;
  logic [PreDepthW-1:0] pre_depth_prev_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pretrig_prev_q   <= 1'b0;
      clear_prev_q     <= 1'b0;
      pre_depth_prev_q <= '0;
    end else begin
      pretrig_prev_q   <= pretrig_i;
      clear_prev_q     <= clear_i;
      pre_depth_prev_q <= pre_depth_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      // The controller enters PRETRIG only from an arm, whose cycle clears
      // the ring, and never arms while in PRETRIG.
      if (pretrig_i && !pretrig_prev_q) begin
        assume (clear_prev_q);
      end
      if (pretrig_i) begin
        assume (!clear_i);
      end
      // pre_depth is latched by the controller at the end of the arm cycle
      // (the clear), so it changes only in the cycle after a clear.
      if (pre_depth_i != pre_depth_prev_q) begin
        assume (clear_prev_q);
      end
      // flush_capt is the controller's FLUSH after a disarm, a state that is
      // neither PRETRIG nor TRIGGERED, so it never comes with store or
      // pretrig.
      if (flush_capt_i) begin
        assume (!store_i && !pretrig_i);
      end
      // The writer frees only entries it has read: a response comes after
      // the burst's last beat, and a beat is sent only after its read.
      if (commit_i && !clear_i) begin
        assume (commit_len_i <= PTR_W'(dut.rp_q - dut.cp_q));
      end
    end
  end

  // ------------------------------------------------------------ properties
  // Counts from the pointers and the clamped depth, computed here rather
  // than taken from the ring's own flags.
  logic [PTR_W-1:0] held;
  logic [PTR_W-1:0] unread;
  logic [PTR_W-1:0] pre_depth;
  assign held = dut.wp_q - dut.cp_q;
  assign unread = dut.wp_q - dut.rp_q;
  assign pre_depth = (pre_depth_i > PreDepthW'(PRE_DEPTH)) ? PTR_W'(PRE_DEPTH) : PTR_W'(pre_depth_i);

  // No write when the ring is full; never more than its depth held.
  p_no_write_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dut.wr_en || clear_i || (held <
      RingDepthCount)));
  p_held_le_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held <= RingDepthCount));
  // Reads only of available entries: the RAM is read only at an entry that
  // is written and not yet read, never before the trigger, and the read
  // pointer stays between the commit and write pointers.
  p_rd_only_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dut.rd_fire || (!pretrig_i && (unread !=
      '0))));
  p_avail_le_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (unread <= held));
  p_pretrig_nothing_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pretrig_i || clear_i || (dut.rp_q ==
      dut.cp_q)));
  // Pre-trigger retention: never more than pre_depth entries held while
  // storing, every push kept while pre_depth is not 0, and the oldest
  // discarded exactly when the ring already holds pre_depth.
  p_pretrig_retention :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pretrig_i && store_i) || (held <= pre_depth
      )));
  // Lemma for the induction: the bound holds in PRETRIG whether storing or
  // not.
  h_pretrig_held_le_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pretrig_i || (held <= pre_depth)));
  p_pretrig_keeps_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(push_i && store_i && pretrig_i) || ((
      dut.wr_en == (pre_depth != '0)) && (dut.discard_oldest == ((pre_depth != '0) && (held ==
      pre_depth))))));

  // With store low (always so in FLUSH, IDLE and HALTED) a push is written
  // only in the flush after a disarm and only with the packer's push_capt: a
  // frame captured before the disarm.
  p_flush_write_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(stored_o && !store_i) || (flush_capt_i &&
      push_capt_i)));

  // Reachability: the ring fills after the trigger, and holds pre_depth
  // entries before it at the largest depth.
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((held == RingDepthCount) && !pretrig_i));
  c_pretrig_at_depth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pretrig_i && (pre_depth == PTR_W'(PRE_DEPTH))
      && (held == pre_depth)));
  c_flush_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (stored_o && flush_capt_i));

endmodule
