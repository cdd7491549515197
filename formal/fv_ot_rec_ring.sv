// Formal wrapper for ot_rec_ring: pointer bounds (no write when full, reads
// only of available entries), pre-trigger retention, the push rule of the
// flush after a disarm, and with ITEM_MAX > 1 whole items (none split at the
// writer's end, none kept or dropped in part).

module fv_ot_rec_ring
  import ot_pkg::*;
#(
    parameter  int unsigned PRE_DEPTH = 4,
    parameter  int unsigned ITEM_MAX  = 1,
    parameter  int unsigned DEPTH     = 2 * PRE_DEPTH,
    localparam int unsigned PTR_W     = $clog2(DEPTH) + 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic                 store_i,
    input logic                 pretrig_i,
    input logic [PreDepthW-1:0] pre_depth_i,
    input logic                 push_i,
    input rec_t                 push_rec_i,
    input logic [ ItemLenW-1:0] push_len_i,
    input logic                 rd_en_i,
    input logic                 commit_i,
    input logic [    PTR_W-1:0] commit_len_i,
    input logic                 push_capt_i,
    input logic                 flush_capt_i
);

  localparam int unsigned RingDepth = DEPTH;
  localparam int unsigned AddrW = PTR_W - 1;
  localparam logic [PTR_W-1:0] RingDepthCount = PTR_W'(RingDepth);
  localparam logic [PTR_W-1:0] ItemMaxCount = PTR_W'(ITEM_MAX);
  localparam bit Items = ITEM_MAX > 1;

  logic [PTR_W-1:0] avail_o;
  logic [PTR_W-1:0] held_o;
  logic [ RecW-1:0] rd_data_o;
  logic             empty_o;
  logic             ovf_o;
  logic             stored_o;
  logic             stored_trig_o;
  logic             dropped_trig_o;

  ot_rec_ring #(
      .PRE_DEPTH(PRE_DEPTH),
      .ITEM_MAX (ITEM_MAX),
      .DEPTH    (DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .store_i       (store_i),
      .pretrig_i     (pretrig_i),
      .pre_depth_i   (pre_depth_i),
      .push_i        (push_i),
      .push_rec_i    (push_rec_i),
      .push_len_i    (push_len_i),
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
  logic [PTR_W-1:0] avail_prev_q;
  logic rd_en_prev_q;
  // Records of the current item still to come after the last push (0: the
  // next push is a head), from the front end's own push_len.
  logic [ItemLenW-1:0] left_q;
  logic is_head;
  assign is_head = left_q == '0;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pretrig_prev_q   <= 1'b0;
      clear_prev_q     <= 1'b0;
      pre_depth_prev_q <= '0;
      avail_prev_q     <= '0;
      rd_en_prev_q     <= 1'b0;
      left_q           <= '0;
    end else begin
      pretrig_prev_q   <= pretrig_i;
      clear_prev_q     <= clear_i;
      pre_depth_prev_q <= pre_depth_i;
      avail_prev_q     <= avail_o;
      rd_en_prev_q     <= rd_en_i;
      if (Items && push_i) begin
        left_q <= is_head ? push_len_i - 1'b1 : left_q - 1'b1;
      end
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
      // The front end pushes an item's records in consecutive cycles, head
      // first, gives the item's record count (1..ITEM_MAX) with the head,
      // and sets item_cont on every record but the last. Arms do not
      // interrupt it. With ITEM_MAX = 1 the ring ignores both, left free.
      if (Items) begin
        if (!is_head) begin
          assume (push_i);
          assume (push_rec_i.item_cont == (left_q > 1));
        end else if (push_i) begin
          assume ((push_len_i >= 1) && (32'(push_len_i) <= ITEM_MAX));
          assume (push_rec_i.item_cont == (push_len_i > 1));
        end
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
  // Before the trigger at most pre_depth records, or one longer item.
  logic [PTR_W-1:0] pre_hold_max;
  assign pre_hold_max = (pre_depth == '0 || pre_depth >= ItemMaxCount) ? pre_depth : ItemMaxCount;
  // The oldest item is discarded at pre_depth records (or more, once an item
  // longer than pre_depth is held).
  logic at_depth;
  assign at_depth = Items ? (held >= pre_depth) : (held == pre_depth);

  // Item shadows, recorded as the RAM is written: which entries hold a head
  // and which carry item_cont, whether the current item's head was written
  // (cleared by an arm), and where the current item starts.
  logic shadow_head_q[RingDepth];
  logic shadow_cont_q[RingDepth];
  logic keep_q;
  logic [PTR_W-1:0] item_start_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RingDepth; i++) begin
        shadow_head_q[i] <= 1'b0;
        shadow_cont_q[i] <= 1'b0;
      end
      keep_q       <= 1'b0;
      item_start_q <= '0;
    end else begin
      if (dut.wr_en) begin
        shadow_head_q[dut.wp_q[AddrW-1:0]] <= is_head;
        shadow_cont_q[dut.wp_q[AddrW-1:0]] <= push_rec_i.item_cont;
      end
      if (clear_i) begin
        keep_q <= 1'b0;
      end else if (push_i && is_head) begin
        keep_q <= dut.wr_en;
      end
      if (push_i && is_head) begin
        item_start_q <= dut.wp_q;
      end
    end
  end

  // The last available entry, and the oldest item's length: the distance
  // from cp to the next head, or to wp.
  logic [AddrW-1:0] avail_last;
  logic [PTR_W-1:0] oldest_len;
  logic             oldest_open;
  assign avail_last = dut.rp_q[AddrW-1:0] + AddrW'(avail_o - 1'b1);
  always_comb begin
    oldest_len  = ItemMaxCount;
    oldest_open = 1'b1;
    for (int i = 1; i < ITEM_MAX; i++) begin
      if (oldest_open && (shadow_head_q[AddrW'(dut.cp_q[AddrW-1:0] + AddrW'(i))] || (PTR_W'(
          dut.cp_q + PTR_W'(i)) == dut.wp_q))) begin
        oldest_len  = PTR_W'(i);
        oldest_open = 1'b0;
      end
    end
  end
  // The current item is the oldest one in the buffer.
  logic oldest_current;
  assign oldest_current = !is_head && keep_q && (dut.cp_q == item_start_q);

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
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pretrig_i && store_i) || (held <=
      pre_hold_max)));
  // Lemma for the induction: the bound holds in PRETRIG whether storing or
  // not.
  h_pretrig_held_le_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pretrig_i || (held <= pre_hold_max)));
  p_pretrig_keeps_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(push_i && is_head && store_i && pretrig_i)
      || ((dut.wr_en == (pre_depth != '0)) && (dut.discard_oldest == ((pre_depth != '0) && at_depth
      )))));

  // With store low (always so in FLUSH, IDLE and HALTED) a push is written
  // only in the flush after a disarm and only with the packer's push_capt: a
  // frame captured before the disarm.
  p_flush_write_captured :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(stored_o && !store_i) || (flush_capt_i &&
      push_capt_i)));

  // avail falls only by the writer's reads or in the cycle after an arm:
  // the obligation the writer's proof assumes of the buffer.
  p_avail_falls_by_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (clear_prev_q || ((PTR_W + 1)'(avail_o) + (
      PTR_W + 1)'(rd_en_prev_q) >= (PTR_W + 1)'(avail_prev_q))));

  // ------------------------------------------------------------------ items
  // No item is split at the writer's end: the entries available to it end
  // at an item's last record.
  p_item_no_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || (avail_o == '0) ||
      !shadow_cont_q[avail_last]));
  // A head's decision covers its whole item: the rest is written exactly
  // when the head was, unless an arm came since, and is neither stored nor
  // dropped on its own for the controller's counts.
  p_item_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || !(push_i && !is_head &&
      !clear_i) || (dut.wr_en == keep_q)));
  p_item_counted_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || !(push_i && !is_head) || !(
      stored_o || dropped_trig_o || dut.drop)));
  // Before the trigger the held records start at a head, and a discard
  // removes exactly the oldest item, never the one being written.
  p_pretrig_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || !(pretrig_i && !clear_i && (held
      != '0)) || shadow_head_q[dut.cp_q[AddrW-1:0]]));
  p_pretrig_discard_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || !dut.discard_oldest || (
      dut.discard_step == oldest_len)));
  p_pretrig_item_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!Items || !(push_i && !is_head && pretrig_i
      && !clear_i && keep_q) || (dut.discard_oldest == ((held >= pre_depth) && !oldest_current))));

  // Reachability: the ring fills after the trigger, and holds pre_depth
  // entries before it at the largest depth.
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((held == RingDepthCount) && !pretrig_i));
  c_pretrig_at_depth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pretrig_i && (pre_depth == PTR_W'(PRE_DEPTH))
      && (held == pre_depth)));
  c_flush_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (stored_o && flush_capt_i));
  // Items: an item of several records discarded before the trigger, held
  // beyond pre_depth, held back from the writer while written, written
  // across the trigger, dropped whole, and the rest of an item discarded
  // after an arm.
  if (Items) begin : g_item_cover
    c_item_discard :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (dut.discard_oldest && (
        dut.discard_step > 1)));
    c_item_over_depth :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (pretrig_i && (held > pre_depth)));
    c_item_held_back :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (!pretrig_i && (avail_o != '0) && (avail_o
        != unread)));
    c_item_across_trigger :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (push_i && !is_head && keep_q && !pretrig_i
        && pretrig_prev_q));
    c_item_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (dut.drop && (push_len_i > 1)));
    c_item_rest_after_arm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (push_i && !is_head && clear_prev_q
        && !keep_q));
  end

endmodule
