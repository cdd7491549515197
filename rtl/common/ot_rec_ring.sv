// Capture buffer: DEPTH records on the 1R1W RAM with write, read and commit
// pointers. Keeps the newest pre_depth records before the trigger, runs as a
// FIFO towards the AXI writer after it, and marks drops; items of up to
// ITEM_MAX records are kept, dropped and handed on whole.
`include "ot_assert.svh"

module ot_rec_ring
  import ot_pkg::*;
#(
    parameter  int unsigned PRE_DEPTH = PreDepthDefault,
    parameter  int unsigned ITEM_MAX  = 1,
    // Entries: at least 2 x PRE_DEPTH; the capture path sizes it so that
    // every lane's item fits beside the pre-trigger records.
    parameter  int unsigned DEPTH     = 2 * PRE_DEPTH,
    localparam int unsigned PTR_W     = $clog2(DEPTH) + 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clear_i,
    input  logic                 store_i,
    input  logic                 pretrig_i,
    input  logic [PreDepthW-1:0] pre_depth_i,
    input  logic                 push_i,
    input  rec_t                 push_rec_i,
    input  logic [ ItemLenW-1:0] push_len_i,
    input  logic                 rd_en_i,
    input  logic                 commit_i,
    input  logic [    PTR_W-1:0] commit_len_i,
    input  logic                 push_capt_i,
    input  logic                 flush_capt_i,
    output logic [    PTR_W-1:0] avail_o,
    output logic [    PTR_W-1:0] held_o,
    output logic [     RecW-1:0] rd_data_o,
    output logic                 empty_o,
    output logic                 ovf_o,
    output logic                 stored_o,
    output logic                 stored_trig_o,
    output logic                 dropped_trig_o
);

  // Entries in the ring. A pointer counts modulo twice that, its top bit
  // acting as the wrap bit, so that full and empty differ.
  localparam int unsigned RingDepth = DEPTH;
  localparam int unsigned AddrW = PTR_W - 1;
  localparam logic [PTR_W-1:0] RingDepthCount = PTR_W'(RingDepth);
  localparam logic [PTR_W-1:0] PreDepthMax = PTR_W'(PRE_DEPTH);
  localparam logic [LostCountW-1:0] DropCountMax = '1;
  // Items of several records need the item state; with one record per item
  // every push is a head and none of it is built.
  localparam bit Items = ITEM_MAX > 1;
  localparam logic [PTR_W-1:0] ItemMaxCount = PTR_W'(ITEM_MAX);

  logic [     PTR_W-1:0] wp_q;
  logic [     PTR_W-1:0] rp_q;
  logic [     PTR_W-1:0] cp_q;
  logic [LostCountW-1:0] drop_cnt_q;
  logic                  ovf_q;

  logic [     PTR_W-1:0] wp_d;
  logic [     PTR_W-1:0] rp_d;
  logic [     PTR_W-1:0] cp_d;
  logic [LostCountW-1:0] drop_cnt_d;
  logic                  ovf_d;

  // Item state: the last push continued its item, the current item's head
  // was written, an item is being written and where it starts.
  logic                  mid_q;
  logic                  item_keep_q;
  logic                  item_busy_q;
  logic [     PTR_W-1:0] item_wp_q;

  logic [     PTR_W-1:0] held;
  logic [     PTR_W-1:0] free;
  logic [     PTR_W-1:0] avail_end;
  logic [     PTR_W-1:0] fifo_avail;
  logic [     PTR_W-1:0] pre_depth;
  logic                  push_cont;
  logic                  push_head;
  logic                  push_more;
  logic                  take;
  logic                  pre_keep;
  logic                  pre_full;
  logic                  ring_full;
  logic                  head_fits;
  logic                  head_wr;
  logic                  more_wr;
  logic                  wr_en;
  logic                  drop;
  logic                  oldest_done;
  logic [     PTR_W-1:0] oldest_len;
  logic                  discard_oldest;
  logic [     PTR_W-1:0] discard_step;
  logic                  rd_fire;
  logic [     PTR_W-1:0] rp_step;
  logic [     PTR_W-1:0] cp_step;
  logic [     PTR_W-1:0] commit_step;
  rec_t                  wr_rec;

  assign held = wp_q - cp_q;
  assign free = RingDepthCount - held;

  // The raw field may exceed PRE_DEPTH; the ring clamps it.
  assign pre_depth = (pre_depth_i > PreDepthW'(PRE_DEPTH)) ? PreDepthMax : PTR_W'(pre_depth_i);

  // ------------------------------------------------------------ item framing
  // A push is a head unless the previous push said its item goes on. The
  // previous push counts whether it was taken or not, so the ring follows
  // the front end's item boundaries across arms and state changes.
  assign push_cont = Items && push_rec_i.item_cont;
  assign push_head = push_i && !mid_q;
  assign push_more = push_i && mid_q;

  // ----------------------------------------------------------- push decision
  // While capturing every head is taken; in a flush after a disarm only a
  // frame captured before the disarm is, so the frame that fired the trigger
  // reaches memory however late it completes.
  // Before the trigger a head is kept only with a non-zero pre_depth, and at
  // pre_depth records the oldest item is discarded to make room (not a loss).
  // After it a head is written while its whole item fits, else dropped.
  // The cycle of an arm restarts the buffer and takes nothing (the
  // controller arms only while storing nothing anyway).
  assign take = push_head && !clear_i && (store_i || (flush_capt_i && push_capt_i));
  assign pre_keep = pre_depth != '0;
  assign pre_full = held >= pre_depth;
  assign ring_full = held == RingDepthCount;
  // The head reserves the entries of its whole item; a push_len of 0 still
  // needs one.
  assign head_fits = !ring_full && (!Items || (32'(push_len_i) <= 32'(free)));

  assign head_wr = take && (pretrig_i ? pre_keep : head_fits);
  assign drop = take && !pretrig_i && !head_fits;
  // The rest of an item follows its head's decision whatever the state now.
  // The head reserved its entries, so the full check only guards against a
  // front end that pushes more records than it announced.
  assign more_wr = push_more && item_keep_q && !ring_full && !clear_i;
  assign wr_en = head_wr || more_wr;

  // Before each record written in PRETRIG at pre_depth or more, the oldest
  // item goes, unless it is the item being written, which stays whole.
  assign oldest_done = !(item_busy_q && (cp_q == item_wp_q));
  assign discard_oldest = wr_en && pretrig_i && pre_full && oldest_done;
  assign discard_step = discard_oldest ? oldest_len : '0;

  // Only heads carry the drops since the previous written head.
  always_comb begin
    wr_rec            = push_rec_i;
    wr_rec.lost       = !mid_q && (drop_cnt_q != '0);
    wr_rec.lost_count = mid_q ? '0 : drop_cnt_q;
  end

  // The writer reads only while entries are available; a stray request at
  // zero, or before the trigger, would move rp past wp or past retention.
  assign rd_fire = rd_en_i && (avail_o != '0);

  // ---------------------------------------------------------------- pointers
  // Reads happen only after the trigger and discards only before it.
  assign rp_step = rd_fire ? PTR_W'(1) : discard_step;
  assign commit_step = commit_i ? commit_len_i : '0;
  assign cp_step = commit_step + discard_step;

  always_comb begin
    wp_d       = wp_q + PTR_W'(wr_en);
    rp_d       = rp_q + rp_step;
    cp_d       = cp_q + cp_step;
    drop_cnt_d = drop_cnt_q;
    ovf_d      = ovf_q || drop;
    if (drop) begin
      if (drop_cnt_q != DropCountMax) begin
        drop_cnt_d = drop_cnt_q + 1'b1;
      end
    end else if (head_wr) begin
      drop_cnt_d = '0;
    end
    if (clear_i) begin
      wp_d       = '0;
      rp_d       = '0;
      cp_d       = '0;
      drop_cnt_d = '0;
      ovf_d      = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_q       <= '0;
      rp_q       <= '0;
      cp_q       <= '0;
      drop_cnt_q <= '0;
      ovf_q      <= 1'b0;
    end else begin
      wp_q       <= wp_d;
      rp_q       <= rp_d;
      cp_q       <= cp_d;
      drop_cnt_q <= drop_cnt_d;
      ovf_q      <= ovf_d;
    end
  end

  // -------------------------------------------------------------- item state
  if (Items) begin : g_items
    logic             mid_d;
    logic             item_keep_d;
    logic             item_busy_d;
    logic [PTR_W-1:0] item_wp_d;
    // item_cont of every entry, for the length of the oldest item at cp.
    logic             cont_q      [ RingDepth];
    logic [AddrW-1:0] scan_addr   [ITEM_MAX-1];
    logic             scan_run    [  ITEM_MAX];

    always_comb begin
      mid_d       = push_i ? push_cont : mid_q;
      item_keep_d = push_head ? head_wr : item_keep_q;
      item_busy_d = item_busy_q;
      item_wp_d   = item_wp_q;
      if (head_wr && push_cont) begin
        item_busy_d = 1'b1;
        item_wp_d   = wp_q;
      end else if (wr_en && !push_cont) begin
        item_busy_d = 1'b0;
      end
      if (clear_i) begin
        item_keep_d = 1'b0;
        item_busy_d = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mid_q       <= 1'b0;
        item_keep_q <= 1'b0;
        item_busy_q <= 1'b0;
        item_wp_q   <= '0;
      end else begin
        mid_q       <= mid_d;
        item_keep_q <= item_keep_d;
        item_busy_q <= item_busy_d;
        item_wp_q   <= item_wp_d;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < RingDepth; i++) begin
          cont_q[i] <= 1'b0;
        end
      end else if (wr_en) begin
        cont_q[wp_q[AddrW-1:0]] <= push_cont;
      end
    end

    // The oldest item runs from cp over its set item_cont flags; an item has
    // at most ITEM_MAX records, so ITEM_MAX - 1 flags decide its length.
    always_comb begin
      scan_run[0] = 1'b1;
      oldest_len  = PTR_W'(1);
      for (int i = 0; i < ITEM_MAX - 1; i++) begin
        scan_addr[i]  = cp_q[AddrW-1:0] + AddrW'(i);
        scan_run[i+1] = scan_run[i] && cont_q[scan_addr[i]];
        if (scan_run[i+1]) begin
          oldest_len = PTR_W'(i + 2);
        end
      end
    end
  end else begin : g_single
    // Every push is a head: item_cont is stored as data only.
    logic unused_cont;
    assign unused_cont = push_cont;
    assign mid_q       = 1'b0;
    assign item_keep_q = 1'b0;
    assign item_busy_q = 1'b0;
    assign item_wp_q   = '0;
    assign oldest_len  = PTR_W'(1);
  end

  // -------------------------------------------------------------------- RAM
  // A read never targets the entry being written: rp == wp means nothing is
  // available, and no write happens when the ring is full.
  ot_ram_1r1w #(
      .DEPTH(RingDepth),
      .WIDTH(RecW)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wp_q[AddrW-1:0]),
      .wr_data_i(wr_rec),
      .rd_en_i  (rd_fire),
      .rd_addr_i(rp_q[AddrW-1:0]),
      .rd_data_o(rd_data_o)
  );

  // ----------------------------------------------------------------- status
  // The records of an item still being written are not available: the
  // writer must never send part of an item that is not wholly here. Before
  // the trigger nothing goes to memory, so the writer sees none.
  assign avail_end = item_busy_q ? item_wp_q : wp_q;
  assign fifo_avail = avail_end - rp_q;
  assign avail_o = pretrig_i ? '0 : fifo_avail;
  assign held_o = held;
  assign empty_o = held == '0;
  assign ovf_o = ovf_q;
  // The controller counts the items written after the trigger item.
  assign stored_o = head_wr;
  assign stored_trig_o = head_wr && push_rec_i.trigger;
  // A flagged item dropped for a full buffer still marks the trigger item:
  // the count starts after it and no later item takes its place.
  assign dropped_trig_o = drop && push_rec_i.trigger;

`ifndef SYNTHESIS
  logic [PTR_W-1:0] read_unacked;
  assign read_unacked = rp_q - cp_q;

  initial begin
    assert (PRE_DEPTH >= 1 && PRE_DEPTH <= PreDepthDefault && (PRE_DEPTH & (PRE_DEPTH - 1)) == 0)
    else $fatal(1, "ot_rec_ring: PRE_DEPTH must be a power of two, 1..32");
    assert (ITEM_MAX >= 1 && ITEM_MAX <= ItemMaxLimit && ITEM_MAX <= PRE_DEPTH)
    else $fatal(1, "ot_rec_ring: ITEM_MAX must be 1..4 and at most PRE_DEPTH");
    assert (DEPTH >= 2 * PRE_DEPTH && DEPTH * RecW <= RingBitsMax && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "ot_rec_ring: DEPTH must be a power of two, 2 x PRE_DEPTH..64");
  end

  `OT_ASSERT(a_held_le_depth, held <= RingDepthCount)
  `OT_ASSERT(a_avail_le_held, fifo_avail <= held)
  `OT_ASSERT(a_rd_only_avail, rd_en_i |-> (avail_o != '0))
  `OT_ASSERT(a_commit_le_read, (commit_i && !clear_i) |-> (commit_len_i <= read_unacked))
  `OT_ASSERT(a_pretrig_nothing_read, (pretrig_i && !clear_i) |-> (rp_q == cp_q))
  `OT_ASSERT(a_no_write_when_full, (wr_en && !clear_i) |-> !ring_full)
  `OT_ASSERT(a_lost_with_count, wr_rec.lost == (wr_rec.lost_count != '0))
  // Before the trigger the ring never holds more than the retention depth,
  // or one item when an item is longer.
  logic [PTR_W-1:0] sva_pre_hold_max;
  assign sva_pre_hold_max = (pre_depth == '0 || pre_depth >= ItemMaxCount) ? pre_depth : ItemMaxCount;
  `OT_ASSERT(a_pretrig_retention, (pretrig_i && store_i) |-> (held <= sva_pre_hold_max))
  // The flush after a disarm and the capture states never overlap.
  `OT_ASSERT(a_flush_capt_not_store, !(flush_capt_i && (store_i || pretrig_i)))
  // The RAM is read only at a written, unread entry, never before the trigger.
  `OT_ASSERT(a_ram_read_avail, rd_fire |-> (!pretrig_i && (fifo_avail != '0)))
  // Before the trigger every head is kept (pre_depth not 0), and the oldest
  // item is discarded exactly when the ring already holds pre_depth records
  // (or more, after an item longer than pre_depth).
  logic sva_pretrig_push;
  logic sva_at_depth;
  logic sva_keeps_newest;
  assign sva_pretrig_push = push_head && store_i && pretrig_i;
  assign sva_at_depth = Items ? (held >= pre_depth) : (held == pre_depth);
  assign sva_keeps_newest = (wr_en == pre_keep) && (discard_oldest == (pre_keep && sva_at_depth));
  `OT_ASSERT(a_pretrig_keeps_newest, sva_pretrig_push |-> sva_keeps_newest)
  // With store low (always so in FLUSH) a push is written only in the flush
  // after a disarm, and only for a frame captured before it.
  `OT_ASSERT(a_flush_write_captured, stored_o && !store_i |-> flush_capt_i && push_capt_i)
  // The writer relies on avail falling only by its reads or at an arm
  // (PRETRIG, where it is 0, follows an arm).
  logic [PTR_W-1:0] sva_avail_prev_q;
  logic             sva_rd_prev_q;
  logic             sva_clear_prev_q;
  logic             sva_avail_kept;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_avail_prev_q <= '0;
      sva_rd_prev_q    <= 1'b0;
      sva_clear_prev_q <= 1'b0;
    end else begin
      sva_avail_prev_q <= avail_o;
      sva_rd_prev_q    <= rd_en_i;
      sva_clear_prev_q <= clear_i;
    end
  end
  assign sva_avail_kept = 32'(avail_o) + 32'(sva_rd_prev_q) >= 32'(sva_avail_prev_q);
  `OT_ASSERT(a_avail_falls_by_read, (!sva_clear_prev_q && !pretrig_i) |-> sva_avail_kept)

  if (Items) begin : g_item_sva
    // The item's records still to come after the current push, from the
    // head's push_len: the front end's count is checked against it.
    logic [ItemLenW-1:0] sva_left_q;
    logic [ItemLenW-1:0] sva_left_now;
    logic                sva_keep_q;
    logic [   PTR_W-1:0] sva_item_start_q;
    logic                sva_head_q       [RingDepth];
    logic [   AddrW-1:0] sva_avail_last;
    assign sva_left_now = mid_q ? sva_left_q : push_len_i;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sva_left_q       <= '0;
        sva_keep_q       <= 1'b0;
        sva_item_start_q <= '0;
      end else begin
        if (push_head) begin
          sva_item_start_q <= wp_q;
        end
        if (push_i && sva_left_now != '0) begin
          sva_left_q <= sva_left_now - 1'b1;
        end
        // Whether the current item's head entered the buffer, from the write
        // pointer rather than the ring's own decision.
        if (clear_i) begin
          sva_keep_q <= 1'b0;
        end else if (push_head) begin
          sva_keep_q <= wp_d != wp_q;
        end
      end
    end
    // Which entries hold a head, recorded as they are written.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int i = 0; i < RingDepth; i++) begin
          sva_head_q[i] <= 1'b0;
        end
      end else if (wr_en) begin
        sva_head_q[wp_q[AddrW-1:0]] <= push_head;
      end
    end
    assign sva_avail_last = rp_q[AddrW-1:0] + AddrW'(fifo_avail - 1'b1);

    // The pushes of an item come in consecutive cycles.
    `OT_ASSERT(a_item_pushes_consecutive, mid_q |-> push_i)
    // A head announces 1..ITEM_MAX records, and item_cont marks every one of
    // them but the last.
    `OT_ASSERT(a_item_head_len, push_head |-> (push_len_i >= 1 && 32'(push_len_i) <= ITEM_MAX))
    `OT_ASSERT(a_item_len_exact,
               push_i |-> (sva_left_now != '0) && (push_cont == (sva_left_now > 1)))
    // Only heads carry the trigger bit: the controller and the writer look
    // for it on heads.
    `OT_ASSERT(a_item_trigger_on_head, push_more |-> !push_rec_i.trigger)
    // The entries available to the writer end at an item's last record.
    `OT_ASSERT(a_item_avail_at_end, (fifo_avail != '0) |-> !g_items.cont_q[sva_avail_last])
    // The rest of an item enters the buffer exactly when its head did, and
    // is neither counted nor dropped on its own.
    `OT_ASSERT(a_item_follows_head, (push_more && !clear_i) |-> (wp_d == wp_q + PTR_W'(sva_keep_q)))
    `OT_ASSERT(a_item_counted_at_head, push_more |-> !(stored_o || drop || dropped_trig_o))
    // The item being written starts inside the buffer and is shorter than
    // ITEM_MAX so far.
    logic [PTR_W-1:0] sva_item_written;
    assign sva_item_written = wp_q - item_wp_q;
    `OT_ASSERT(a_item_busy_bounds,
               item_busy_q |-> (sva_item_written >= 1) && (sva_item_written < ItemMaxCount)
               && (sva_item_written <= held))
    // A pre-trigger discard removes exactly the oldest item: up to the next
    // recorded head, or to wp.
    logic [PTR_W-1:0] sva_oldest_len;
    logic             sva_oldest_open;
    logic [PTR_W-1:0] sva_scan_ptr;
    always_comb begin
      sva_oldest_len  = ItemMaxCount;
      sva_oldest_open = 1'b1;
      sva_scan_ptr    = cp_q;
      for (int i = 1; i < ITEM_MAX; i++) begin
        sva_scan_ptr = cp_q + PTR_W'(i);
        if (sva_oldest_open && (sva_head_q[sva_scan_ptr[AddrW-1:0]] || (sva_scan_ptr == wp_q))) begin
          sva_oldest_len  = PTR_W'(i);
          sva_oldest_open = 1'b0;
        end
      end
    end
    `OT_ASSERT(a_pretrig_discard_item, discard_oldest |-> (discard_step == sva_oldest_len))
    // Before the trigger the rest of a kept item discards the oldest item at
    // pre_depth or more, but never the item itself.
    logic sva_rest_pretrig;
    logic sva_oldest_is_current;
    assign sva_rest_pretrig = push_more && pretrig_i && !clear_i && sva_keep_q;
    assign sva_oldest_is_current = cp_q == sva_item_start_q;
    `OT_ASSERT(a_pretrig_item_rest,
               sva_rest_pretrig |-> (discard_oldest == (pre_full && !sva_oldest_is_current)))
    // Before the trigger the held records start at a head.
    `OT_ASSERT(a_pretrig_at_head,
               (pretrig_i && !clear_i && held != '0) |-> sva_head_q[cp_q[AddrW-1:0]])
  end
`endif

endmodule
