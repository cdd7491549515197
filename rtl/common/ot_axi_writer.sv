// AXI4 burst writer: drains the capture buffer into the memory ring with INCR
// bursts that cross neither a 4 KB boundary nor the ring end, keeps up to
// MAX_OUTSTANDING bursts awaiting their response, and reports the write
// pointer behind the last acknowledged burst and the trigger record's address.
`include "ot_assert.svh"

module ot_axi_writer
  import ot_pkg::*;
#(
    parameter int unsigned BURST_LEN = BurstLenDefault,
    parameter int unsigned MAX_OUTSTANDING = MaxOutstandingDefault,
    parameter int unsigned PTR_W = 7,
    parameter logic [AxiIdW-1:0] AW_ID = AwIdDefault,
    parameter logic [3:0] AW_CACHE = AwCacheDefault,
    parameter logic [2:0] AW_PROT = AwProtDefault,
    parameter type axi_req_t = ot_pkg::axi_req_t,
    parameter type axi_rsp_t = ot_pkg::axi_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic     [     AxiAddrW-1:0] ring_base_i,
    input  logic     [     AxiAddrW-1:0] ring_size_i,
    input  logic     [FlushTimeoutW-1:0] flush_timeout_i,
    input  logic                         drain_i,
    input  logic                         flush_i,
    input  logic     [        PTR_W-1:0] avail_i,
    input  logic     [         RecW-1:0] rd_data_i,
    input  axi_rsp_t                     axi_rsp_i,
    input  logic                         trig_lost_i,
    output logic                         rd_en_o,
    output logic                         commit_o,
    output logic     [        PTR_W-1:0] commit_len_o,
    output axi_req_t                     axi_req_o,
    output logic     [     AxiAddrW-1:0] wr_ptr_o,
    output logic                         bus_err_o,
    output logic                         wrap_o,
    output logic                         idle_o,
    output logic     [     AxiAddrW-1:0] trig_addr_o,
    output logic                         trig_addr_valid_o
);

  // ------------------------------------------------------------- constants
  localparam int unsigned BeatShift = 3;  // 8-byte beats, AWSIZE 3
  localparam int unsigned LenW = $clog2(BURST_LEN + 1);
  // One bit wider than both operands of the full-burst compare.
  localparam int unsigned CmpW = ((LenW > PTR_W) ? LenW : PTR_W) + 1;
  localparam int unsigned RingBeatsW = AxiAddrW - BeatShift;
  localparam int unsigned PageBeats = AxiBoundaryBytes / RecBytes;
  localparam int unsigned PageBeatsW = $clog2(PageBeats + 1);
  localparam int unsigned PageOffLsb = BeatShift;
  localparam int unsigned PageOffMsb = $clog2(AxiBoundaryBytes) - 1;
  localparam int unsigned OutCntW = $clog2(MAX_OUTSTANDING + 1);
  localparam int unsigned AxiLenW = 8;
  localparam logic [LenW-1:0] BurstLenMax = LenW'(BURST_LEN);
  localparam logic [OutCntW-1:0] OutstandingMax = OutCntW'(MAX_OUTSTANDING);
  localparam logic [FlushTimeoutW-1:0] WaitMax = '1;
  localparam logic [PageBeatsW-1:0] PageBeatsCount = PageBeatsW'(PageBeats);
  localparam logic [RecBytes-1:0] StrbAll = '1;
  localparam logic [OutCntW:0] RespOne = (OutCntW + 1)'(1);

  // ------------------------------------------------------------- registers
  axi_req_t                           req_q;
  axi_req_t                           req_d;

  // Next burst: its address and the beats left before the ring end. While
  // fresh_q is set (from an arm to the first burst) both follow the
  // configuration inputs, which the controller latches at the end of the arm
  // cycle.
  logic                               fresh_q;
  logic                               fresh_d;
  logic     [           AxiAddrW-1:0] next_addr_q;
  logic     [           AxiAddrW-1:0] next_addr_d;
  logic     [         RingBeatsW-1:0] ring_left_q;
  logic     [         RingBeatsW-1:0] ring_left_d;

  // Burst limit, computed one cycle ahead from registered values only.
  logic     [               LenW-1:0] limit_q;
  logic     [               LenW-1:0] limit_d;
  logic                               limit_valid_q;
  logic                               limit_valid_d;

  // The address update for an issued burst happens in the cycle after issue,
  // so that the issue decision and the 32-bit adders are not chained.
  logic                               upd_q;
  logic     [               LenW-1:0] upd_len_q;
  logic     [               LenW-1:0] upd_len_d;

  logic     [            OutCntW-1:0] out_cnt_q;
  logic     [            OutCntW-1:0] out_cnt_d;
  logic     [              PTR_W-1:0] unread_q;
  logic     [              PTR_W-1:0] avail_eff_q;
  logic     [              PTR_W-1:0] unread_d;
  logic     [      FlushTimeoutW-1:0] wait_q;
  logic     [      FlushTimeoutW-1:0] wait_d;

  logic     [           AxiAddrW-1:0] wr_ptr_q;
  logic     [           AxiAddrW-1:0] wr_ptr_d;
  logic                               bus_err_q;
  logic                               bus_err_d;
  logic                               wrap_q;
  logic                               wrap_d;

  // Lengths of issued bursts whose buffer reads have not started, oldest at 0.
  logic     [               LenW-1:0] rd_fifo_q      [MAX_OUTSTANDING];
  logic     [               LenW-1:0] rd_fifo_d      [MAX_OUTSTANDING];
  logic     [            OutCntW-1:0] rd_fifo_cnt_q;
  logic     [            OutCntW-1:0] rd_fifo_cnt_d;
  logic     [               LenW-1:0] rd_left_q;
  logic     [               LenW-1:0] rd_left_d;

  // Length and ring-end flag of each burst awaiting its response, oldest at 0.
  logic     [               LenW-1:0] b_len_q        [MAX_OUTSTANDING];
  logic     [               LenW-1:0] b_len_d        [MAX_OUTSTANDING];
  logic     [    MAX_OUTSTANDING-1:0] b_wraps_q;
  logic     [    MAX_OUTSTANDING-1:0] b_wraps_d;
  logic     [            OutCntW-1:0] b_cnt_q;
  logic     [            OutCntW-1:0] b_cnt_d;

  // Read-ahead pipeline: a read in flight (data on rd_data_i this cycle) and
  // one skid entry behind the W register.
  logic                               rd_pend_q;
  logic                               rd_last_q;
  logic                               rd_last_d;
  logic                               skid_valid_q;
  logic                               skid_valid_d;
  logic                               skid_last_q;
  logic                               skid_last_d;
  logic     [               RecW-1:0] skid_data_q;
  logic     [               RecW-1:0] skid_data_d;

  // Trigger address: the address of the next W beat and the beats left to
  // the ring end, the first trigger beat's address, and the responses still
  // to come up to and including that beat's burst (0: none awaited).
  logic     [           AxiAddrW-1:0] w_addr_q;
  logic     [           AxiAddrW-1:0] w_addr_d;
  logic     [         RingBeatsW-1:0] w_left_q;
  logic     [         RingBeatsW-1:0] w_left_d;
  logic     [            OutCntW-1:0] w_done_q;
  logic     [            OutCntW-1:0] w_done_d;
  logic                               trig_found_q;
  logic                               trig_found_d;
  logic     [           AxiAddrW-1:0] trig_addr_q;
  logic     [           AxiAddrW-1:0] trig_addr_d;
  logic     [              OutCntW:0] trig_wait_q;
  logic     [              OutCntW:0] trig_wait_d;
  logic                               trig_valid_q;
  logic                               trig_valid_d;

  // ---------------------------------------------------------- combinational
  logic     [           AxiAddrW-1:0] base_aligned;
  logic     [         RingBeatsW-1:0] size_beats;
  logic     [PageOffMsb-PageOffLsb:0] limit_src_page;
  logic     [         RingBeatsW-1:0] limit_src_ring;
  logic     [         PageBeatsW-1:0] page_left;

  logic     [              PTR_W-1:0] avail_free;
  logic     [              PTR_W-1:0] avail_eff_d;
  logic                               full_ok;
  logic                               short_ok;
  logic                               can_issue;
  logic                               issue;
  logic     [               LenW-1:0] issue_len;

  logic                               upd_wraps;
  logic                               aw_fire;
  logic                               w_fire;
  logic                               b_fire;
  logic                               b_err;
  logic                               b_ok;
  logic     [                    1:0] pipe_cnt;
  logic                               rd_room;
  logic                               rd_more;
  logic                               rd_en;
  logic                               w_trig_beat;
  logic                               b_of_trig;

  // Bits 2:0 of the ring base and size are ignored (8-byte beats); the B
  // channel's ID is always the writer's single ID.
  logic                               unused_inputs;
  assign unused_inputs = ^{ring_base_i[BeatShift-1:0], ring_size_i[BeatShift-1:0],
                           axi_rsp_i.b_id, axi_rsp_i.b_resp[0]};

  assign base_aligned = {ring_base_i[AxiAddrW-1:BeatShift], BeatShift'(0)};
  assign size_beats = ring_size_i[AxiAddrW-1:BeatShift];

  // ----------------------------------------------------------- burst limit
  // limit = min(BURST_LEN, beats to the ring end, beats to the next 4 KB
  // boundary). The source is the configuration itself while fresh, so the
  // limit is right in the first cycle a burst may issue after an arm.
  always_comb begin
    if (fresh_q) begin
      limit_src_page = base_aligned[PageOffMsb:PageOffLsb];
      limit_src_ring = size_beats;
    end else begin
      limit_src_page = next_addr_q[PageOffMsb:PageOffLsb];
      limit_src_ring = ring_left_q;
    end
    page_left = PageBeatsCount - PageBeatsW'(limit_src_page);
    limit_d   = BurstLenMax;
    if (limit_src_ring < RingBeatsW'(BURST_LEN)) begin
      limit_d = LenW'(limit_src_ring);
    end
    if (page_left < PageBeatsW'(limit_d)) begin
      limit_d = LenW'(page_left);
    end
  end

  // The limit register lags its sources by one cycle: it is not used in the
  // two cycles after an issue (address update, then limit update) nor in the
  // cycle after an arm.
  assign limit_valid_d = !(issue || upd_q || start_i);

  // ---------------------------------------------------------- issue decision
  // Entries already claimed by issued bursts but not yet read are still in
  // the buffer's avail count; they are not available for the next burst.
  // The difference is registered so that the buffer's pointer logic and the
  // issue decision are not chained. One cycle old, it can only fall short of
  // the true count (by the last cycle's push), never exceed it: reads lower
  // both terms alike, and the cycle after an issue, in which the value does
  // not yet include it, is one in which limit_valid_q blocks issue.
  assign avail_free = avail_i - unread_q;
  assign avail_eff_d = start_i ? '0 : avail_free;
  assign full_ok = CmpW'(avail_eff_q) >= CmpW'(limit_q);
  assign short_ok = (avail_eff_q != '0) && (flush_i || (wait_q >= flush_timeout_i));

  // A response with an error in this cycle already blocks a new address, so
  // that no burst is issued once a slave error has been seen.
  assign b_fire = req_q.b_ready && axi_rsp_i.b_valid;
  assign b_err = b_fire && axi_rsp_i.b_resp[1];
  assign b_ok = b_fire && !axi_rsp_i.b_resp[1];

  // An arm takes effect only while the controller is idle or halted, when
  // drain_i is low, so start_i is not needed here: arm_i stays off this path.
  assign can_issue = drain_i && !bus_err_q && !b_err && (out_cnt_q < OutstandingMax)
                     && !req_q.aw_valid && limit_valid_q && (limit_q != '0);
  assign issue = can_issue && (full_ok || short_ok);
  // A short burst only issues below the limit, so its length fits LenW.
  assign issue_len = full_ok ? limit_q : LenW'(avail_eff_q);

  // Flush timer: cycles with data waiting and no burst issued.
  always_comb begin
    wait_d = wait_q;
    if (start_i || issue || (avail_eff_q == '0)) begin
      wait_d = '0;
    end else if (wait_q != WaitMax) begin
      wait_d = wait_q + 1'b1;
    end
  end

  // ------------------------------------------------------- next burst state
  // A burst that ends exactly at the ring end sends the next one to the base.
  assign upd_wraps = ring_left_q == RingBeatsW'(upd_len_q);

  always_comb begin
    fresh_d     = fresh_q;
    next_addr_d = next_addr_q;
    ring_left_d = ring_left_q;
    upd_len_d   = issue ? issue_len : upd_len_q;
    if (start_i || fresh_q) begin
      next_addr_d = base_aligned;
      ring_left_d = size_beats;
    end else if (upd_q) begin
      if (upd_wraps) begin
        next_addr_d = base_aligned;
        ring_left_d = size_beats;
      end else begin
        next_addr_d = next_addr_q + (AxiAddrW'(upd_len_q) << BeatShift);
        ring_left_d = ring_left_q - RingBeatsW'(upd_len_q);
      end
    end
    if (start_i) begin
      fresh_d = 1'b1;
    end else if (issue) begin
      fresh_d = 1'b0;
    end
  end

  // -------------------------------------------------------------- AW channel
  // Every request field comes from req_q. AW payload and AWVALID are held
  // until AWREADY, as the AXI4 handshake requires.
  assign aw_fire = req_q.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = req_q.w_valid && axi_rsp_i.w_ready;

  // Beats held or arriving: the W register, the skid entry and a read whose
  // data is on rd_data_i now. A new read is started only if its data, next
  // cycle, finds room even when W is stalled then.
  assign pipe_cnt = 2'(req_q.w_valid) + 2'(skid_valid_q) + 2'(rd_pend_q);
  assign rd_room = (pipe_cnt < 2'd2) || ((pipe_cnt == 2'd2) && w_fire);
  assign rd_more = (rd_left_q != '0) || (rd_fifo_cnt_q != '0);
  assign rd_en = rd_room && rd_more;

  always_comb begin
    req_d = req_q;
    // AW channel
    if (aw_fire) begin
      req_d.aw_valid = 1'b0;
    end
    if (issue) begin
      req_d.aw_valid = 1'b1;
      req_d.aw.addr  = next_addr_q;
      req_d.aw.len   = AxiLenW'(issue_len) - AxiLenW'(1);
      req_d.aw.id    = AW_ID;
      req_d.aw.size  = AxiSize8Bytes;
      req_d.aw.burst = AxiBurstIncr;
      req_d.aw.lock  = 1'b0;
      req_d.aw.cache = AW_CACHE;
      req_d.aw.prot  = AW_PROT;
    end
    // W channel: the payload changes only when the register is empty or its
    // beat is taken in this cycle, so it is stable while WVALID waits.
    skid_valid_d = skid_valid_q;
    skid_data_d  = skid_data_q;
    skid_last_d  = skid_last_q;
    if (!req_q.w_valid || w_fire) begin
      req_d.w.strb = StrbAll;
      if (skid_valid_q) begin
        req_d.w_valid = 1'b1;
        req_d.w.data  = skid_data_q;
        req_d.w.last  = skid_last_q;
        skid_valid_d  = rd_pend_q;
        skid_data_d   = rd_data_i;
        skid_last_d   = rd_last_q;
      end else if (rd_pend_q) begin
        req_d.w_valid = 1'b1;
        req_d.w.data  = rd_data_i;
        req_d.w.last  = rd_last_q;
      end else begin
        req_d.w_valid = 1'b0;
      end
    end else if (rd_pend_q) begin
      skid_valid_d = 1'b1;
      skid_data_d  = rd_data_i;
      skid_last_d  = rd_last_q;
    end
    // B channel: always ready.
    req_d.b_ready = 1'b1;
  end

  // ------------------------------------------------------------ buffer reads
  // Reads follow the issued bursts in order; each beat carries its WLAST.
  always_comb begin
    rd_fifo_d     = rd_fifo_q;
    rd_fifo_cnt_d = rd_fifo_cnt_q;
    rd_left_d     = rd_left_q;
    rd_last_d     = rd_last_q;
    if (rd_en) begin
      if (rd_left_q != '0) begin
        rd_left_d = rd_left_q - 1'b1;
        rd_last_d = rd_left_q == LenW'(1);
      end else begin
        rd_left_d = rd_fifo_q[0] - 1'b1;
        rd_last_d = rd_fifo_q[0] == LenW'(1);
        for (int idx = 0; idx < MAX_OUTSTANDING - 1; idx++) begin
          rd_fifo_d[idx] = rd_fifo_q[idx+1];
        end
        rd_fifo_cnt_d = rd_fifo_cnt_q - 1'b1;
      end
    end
    if (issue) begin
      for (int idx = 0; idx < MAX_OUTSTANDING; idx++) begin
        if (OutCntW'(idx) == rd_fifo_cnt_d) begin
          rd_fifo_d[idx] = issue_len;
        end
      end
      rd_fifo_cnt_d = rd_fifo_cnt_d + 1'b1;
    end
  end

  always_comb begin
    unread_d = unread_q;
    if (issue) begin
      unread_d = unread_d + PTR_W'(issue_len);
    end
    if (rd_en) begin
      unread_d = unread_d - 1'b1;
    end
  end

  // ---------------------------------------------------- responses and commit
  // Responses come in issue order (one ID). A burst's entry is pushed in its
  // address-update cycle, well before its last W beat can be accepted.
  always_comb begin
    b_len_d   = b_len_q;
    b_wraps_d = b_wraps_q;
    b_cnt_d   = b_cnt_q;
    out_cnt_d = out_cnt_q;
    wr_ptr_d  = wr_ptr_q;
    bus_err_d = bus_err_q;
    wrap_d    = wrap_q;
    if (b_fire && (b_cnt_q != '0)) begin
      for (int idx = 0; idx < MAX_OUTSTANDING - 1; idx++) begin
        b_len_d[idx]   = b_len_q[idx+1];
        b_wraps_d[idx] = b_wraps_q[idx+1];
      end
      b_cnt_d = b_cnt_q - 1'b1;
    end
    if (upd_q) begin
      for (int idx = 0; idx < MAX_OUTSTANDING; idx++) begin
        if (OutCntW'(idx) == b_cnt_d) begin
          b_len_d[idx]   = upd_len_q;
          b_wraps_d[idx] = upd_wraps;
        end
      end
      b_cnt_d = b_cnt_d + 1'b1;
    end
    if (b_fire && (out_cnt_q != '0)) begin
      out_cnt_d = out_cnt_q - 1'b1;
    end
    if (issue) begin
      out_cnt_d = out_cnt_d + 1'b1;
    end
    // After a slave error the pointer freezes: memory below it holds only
    // acknowledged records.
    if (commit_o) begin
      if (b_wraps_q[0]) begin
        wr_ptr_d = base_aligned;
        wrap_d   = 1'b1;
      end else begin
        wr_ptr_d = wr_ptr_q + (AxiAddrW'(b_len_q[0]) << BeatShift);
      end
    end
    if (b_err) begin
      bus_err_d = 1'b1;
    end
    if (start_i || fresh_q) begin
      wr_ptr_d = base_aligned;
    end
    if (start_i) begin
      bus_err_d = 1'b0;
      wrap_d    = 1'b0;
    end
  end

  assign commit_o     = b_ok && !bus_err_q && (b_cnt_q != '0);
  assign commit_len_o = PTR_W'(b_len_q[0]);

  // ------------------------------------------------------- trigger address
  // Bursts cover the ring in order from the base, so the W beats do too: a
  // beat counter that wraps at the ring end names every beat's address. It
  // is loaded with the first burst of a capture, before any beat can go.
  assign w_trig_beat  = w_fire && req_q.w.data[RecTriggerBit] && !trig_found_q;
  // Responses follow the last W beats in order; the trigger beat's burst is
  // the one after those already complete on W and awaiting a response.
  assign b_of_trig    = b_fire && (trig_wait_q == RespOne);

  always_comb begin
    w_addr_d     = w_addr_q;
    w_left_d     = w_left_q;
    w_done_d     = w_done_q;
    trig_found_d = trig_found_q;
    trig_addr_d  = trig_addr_q;
    trig_wait_d  = trig_wait_q;
    trig_valid_d = trig_valid_q;
    if (fresh_q && issue) begin
      w_addr_d = next_addr_q;
      w_left_d = ring_left_q;
    end else if (w_fire) begin
      if (w_left_q == RingBeatsW'(1)) begin
        w_addr_d = base_aligned;
        w_left_d = size_beats;
      end else begin
        w_addr_d = w_addr_q + RecBytes;
        w_left_d = w_left_q - 1'b1;
      end
    end
    if (b_fire && (w_done_q != '0)) begin
      w_done_d = w_done_d - 1'b1;
    end
    if (w_fire && req_q.w.last) begin
      w_done_d = w_done_d + 1'b1;
    end
    if (b_fire && (trig_wait_q != '0)) begin
      trig_wait_d = trig_wait_q - 1'b1;
    end
    if (w_trig_beat) begin
      trig_found_d = 1'b1;
      trig_addr_d = w_addr_q;
      // This cycle's response belongs to an older burst.
      trig_wait_d = (OutCntW + 1)'(w_done_q) - (OutCntW + 1)'(b_fire && (w_done_q != '0)) + RespOne;
    end
    // A trigger record dropped before memory leaves the address invalid for
    // the whole capture: a later flagged record is not the trigger record.
    if (trig_lost_i && !trig_found_q) begin
      trig_found_d = 1'b1;
    end
    // Valid exactly when the response commits that burst, as wr_ptr_o does.
    if (b_of_trig && commit_o) begin
      trig_valid_d = 1'b1;
    end
    if (start_i) begin
      w_done_d     = '0;
      trig_found_d = 1'b0;
      trig_addr_d  = '0;
      trig_wait_d  = '0;
      trig_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_addr_q     <= '0;
      w_left_q     <= '0;
      w_done_q     <= '0;
      trig_found_q <= 1'b0;
      trig_addr_q  <= '0;
      trig_wait_q  <= '0;
      trig_valid_q <= 1'b0;
    end else begin
      w_addr_q     <= w_addr_d;
      w_left_q     <= w_left_d;
      w_done_q     <= w_done_d;
      trig_found_q <= trig_found_d;
      trig_addr_q  <= trig_addr_d;
      trig_wait_q  <= trig_wait_d;
      trig_valid_q <= trig_valid_d;
    end
  end

  // -------------------------------------------------------------------- flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Out of reset AWVALID and WVALID are low, as the AXI4 reset rules
      // require; the fixed attributes hold their only legal values.
      req_q          <= '0;
      req_q.aw.id    <= AW_ID;
      req_q.aw.size  <= AxiSize8Bytes;
      req_q.aw.burst <= AxiBurstIncr;
      req_q.aw.cache <= AW_CACHE;
      req_q.aw.prot  <= AW_PROT;
      req_q.w.strb   <= StrbAll;
      req_q.b_ready  <= 1'b1;
    end else begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= 1'b0;
      next_addr_q   <= '0;
      ring_left_q   <= '0;
      limit_q       <= '0;
      limit_valid_q <= 1'b0;
      upd_q         <= 1'b0;
      upd_len_q     <= '0;
      out_cnt_q     <= '0;
      unread_q      <= '0;
      avail_eff_q   <= '0;
      wait_q        <= '0;
      wr_ptr_q      <= '0;
      bus_err_q     <= 1'b0;
      wrap_q        <= 1'b0;
    end else begin
      fresh_q       <= fresh_d;
      next_addr_q   <= next_addr_d;
      ring_left_q   <= ring_left_d;
      limit_q       <= limit_d;
      limit_valid_q <= limit_valid_d;
      upd_q         <= issue;
      upd_len_q     <= upd_len_d;
      out_cnt_q     <= out_cnt_d;
      unread_q      <= unread_d;
      avail_eff_q   <= avail_eff_d;
      wait_q        <= wait_d;
      wr_ptr_q      <= wr_ptr_d;
      bus_err_q     <= bus_err_d;
      wrap_q        <= wrap_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_fifo_q     <= '{default: '0};
      rd_fifo_cnt_q <= '0;
      rd_left_q     <= '0;
      rd_pend_q     <= 1'b0;
      rd_last_q     <= 1'b0;
      skid_valid_q  <= 1'b0;
      skid_last_q   <= 1'b0;
      b_len_q       <= '{default: '0};
      b_wraps_q     <= '0;
      b_cnt_q       <= '0;
    end else begin
      rd_fifo_q     <= rd_fifo_d;
      rd_fifo_cnt_q <= rd_fifo_cnt_d;
      rd_left_q     <= rd_left_d;
      rd_pend_q     <= rd_en;
      rd_last_q     <= rd_last_d;
      skid_valid_q  <= skid_valid_d;
      skid_last_q   <= skid_last_d;
      b_len_q       <= b_len_d;
      b_wraps_q     <= b_wraps_d;
      b_cnt_q       <= b_cnt_d;
    end
  end

  // The skid data is data only: it is read only while skid_valid_q is set,
  // which is reset, so it needs no reset of its own.
  always_ff @(posedge clk_i) begin
    skid_data_q <= skid_data_d;
  end

  // ---------------------------------------------------------------- outputs
  assign axi_req_o = req_q;
  assign rd_en_o   = rd_en;
  assign wr_ptr_o  = wr_ptr_q;
  assign bus_err_o = bus_err_q;
  assign wrap_o    = wrap_q;
  assign idle_o    = out_cnt_q == '0;
  assign trig_addr_o = trig_addr_q;
  assign trig_addr_valid_o = trig_valid_q;

  // --------------------------------------------------- elaboration checks
  localparam bit BurstLenLegal = (BURST_LEN >= 1) && (BURST_LEN <= AxiMaxBurstLen);
  localparam bit PtrWLegal = BURST_LEN < 2 ** PTR_W;
  localparam bit OutstandingLegal = MAX_OUTSTANDING >= 1;
  localparam bit AxiTypeLegal = ($bits(
      axi_req_o.w.data
  ) == RecW) && ($bits(
      axi_req_o.aw.addr
  ) == AxiAddrW) && ($bits(
      axi_req_o.aw.len
  ) == AxiLenW);
  localparam bit ParamsLegal = BurstLenLegal && PtrWLegal && OutstandingLegal && AxiTypeLegal;

  if (!BurstLenLegal) begin : g_bad_burst_len
    $fatal(1, "ot_axi_writer: BURST_LEN must be 1..256");
  end
  if (!PtrWLegal) begin : g_bad_ptr_w
    $fatal(1, "ot_axi_writer: PTR_W too narrow for BURST_LEN");
  end
  if (!OutstandingLegal) begin : g_bad_outstanding
    $fatal(1, "ot_axi_writer: MAX_OUTSTANDING must be at least 1");
  end
  if (!AxiTypeLegal) begin : g_bad_axi_type
    $fatal(1, "ot_axi_writer: axi_req_t needs 64-bit data, 32-bit address, 8-bit len");
  end

`ifndef SYNTHESIS
  // The checks above are warnings in Verilator, which a build with -Wno-fatal
  // passes; this stops such a simulation at time 0.
  initial begin
    assert (ParamsLegal)
    else $fatal(1, "ot_axi_writer: illegal parameter set");
  end

  // ----------------------------------------------------------- assertions
  // Reference for WLAST: lengths of presented bursts (from AWLEN) whose
  // last W beat has not been accepted, and the beats accepted in the oldest.
  logic [   AxiLenW:0] sva_len_q       [MAX_OUTSTANDING+1];
  logic [   AxiLenW:0] sva_len_d       [MAX_OUTSTANDING+1];
  logic [   OutCntW:0] sva_cnt_q;
  logic [   OutCntW:0] sva_cnt_d;
  logic [   AxiLenW:0] sva_beat_q;
  logic                sva_aw_held_q;
  logic                sva_aw_new;
  logic                sva_aw_stall;
  logic                sva_w_stall;
  logic                sva_aw_fixed_ok;
  logic                sva_w_last_due;
  logic [   AxiLenW:0] sva_aw_beats;
  logic [        12:0] sva_page_end;
  logic [  AxiAddrW:0] sva_ring_end;
  logic [AxiAddrW-1:0] sva_aw_off;

  assign sva_aw_new = req_q.aw_valid && !sva_aw_held_q;
  assign sva_aw_stall = req_q.aw_valid && !axi_rsp_i.aw_ready;
  assign sva_w_stall = req_q.w_valid && !axi_rsp_i.w_ready;
  assign sva_aw_fixed_ok = (req_q.aw.size == AxiSize8Bytes) && (req_q.aw.burst == AxiBurstIncr)
                           && (req_q.aw.id == AW_ID) && !req_q.aw.lock
                           && (req_q.aw.cache == AW_CACHE) && (req_q.aw.prot == AW_PROT);
  assign sva_aw_beats = (AxiLenW + 1)'(req_q.aw.len) + 1'b1;
  assign sva_w_last_due = (sva_cnt_q != '0) && ((sva_beat_q + 1'b1) == sva_len_q[0]);
  assign sva_page_end = 13'(req_q.aw.addr[PageOffMsb:0]) + (13'(sva_aw_beats) << BeatShift);
  assign sva_aw_off = req_q.aw.addr - base_aligned;
  assign sva_ring_end = (AxiAddrW + 1)'(sva_aw_off) + ((AxiAddrW + 1)'(sva_aw_beats) << BeatShift);

  always_comb begin
    sva_len_d = sva_len_q;
    sva_cnt_d = sva_cnt_q;
    if (w_fire && req_q.w.last && (sva_cnt_q != '0)) begin
      for (int idx = 0; idx < MAX_OUTSTANDING; idx++) begin
        sva_len_d[idx] = sva_len_q[idx+1];
      end
      sva_cnt_d = sva_cnt_q - 1'b1;
    end
    if (sva_aw_new) begin
      for (int idx = 0; idx <= MAX_OUTSTANDING; idx++) begin
        if ((OutCntW + 1)'(idx) == sva_cnt_d) begin
          sva_len_d[idx] = sva_aw_beats;
        end
      end
      sva_cnt_d = sva_cnt_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_len_q     <= '{default: '0};
      sva_cnt_q     <= '0;
      sva_beat_q    <= '0;
      sva_aw_held_q <= 1'b0;
    end else begin
      sva_len_q     <= sva_len_d;
      sva_cnt_q     <= sva_cnt_d;
      sva_aw_held_q <= sva_aw_stall;
      if (w_fire) begin
        sva_beat_q <= req_q.w.last ? '0 : sva_beat_q + 1'b1;
      end
    end
  end

  // AXI4 handshake rules: once VALID is high, VALID and payload hold until
  // READY.
  `OT_ASSERT(a_aw_stable, sva_aw_stall |=> (req_q.aw_valid && $stable(req_q.aw)))
  `OT_ASSERT(a_w_stable, sva_w_stall |=> (req_q.w_valid && $stable(req_q.w)))
  // Fixed attributes.
  `OT_ASSERT(a_aw_fixed, req_q.aw_valid |-> sva_aw_fixed_ok)
  `OT_ASSERT(a_w_strb_full, req_q.w_valid |-> (req_q.w.strb == StrbAll))
  `OT_ASSERT(a_b_ready, req_q.b_ready)
  // Burst shape: at most BURST_LEN beats, inside one 4 KB page and the ring.
  `OT_ASSERT(a_aw_len_max, req_q.aw_valid |-> (sva_aw_beats <= (AxiLenW + 1)'(BURST_LEN)))
  `OT_ASSERT(a_aw_no_4k_cross, sva_aw_new |-> (sva_page_end <= 13'(AxiBoundaryBytes)))
  `OT_ASSERT(a_aw_in_ring,
             sva_aw_new |-> (sva_ring_end <= (AxiAddrW + 1)'(size_beats) << BeatShift))
  `OT_ASSERT(a_aw_beat_aligned, req_q.aw_valid |-> (req_q.aw.addr[BeatShift-1:0] == '0))
  // WLAST on exactly the last beat of each burst, so every burst gets
  // AWLEN + 1 beats; no W beat without a presented or issued burst.
  `OT_ASSERT(a_w_last_exact, (w_fire && (sva_cnt_q != '0)) |-> (req_q.w.last == sva_w_last_due))
  `OT_ASSERT(a_w_has_burst, req_q.w_valid |-> ((sva_cnt_q != '0) || sva_aw_new))
  `OT_ASSERT(a_sva_fifo_bound, sva_cnt_q <= (OutCntW + 1)'(MAX_OUTSTANDING))
  // Outstanding bursts and their bookkeeping.
  `OT_ASSERT(a_out_cnt_max, out_cnt_q <= OutstandingMax)
  `OT_ASSERT(a_b_fifo_tracks, (b_cnt_q == out_cnt_q) || ((b_cnt_q + 1'b1 == out_cnt_q) && upd_q))
  `OT_ASSERT(a_rd_fifo_bound, rd_fifo_cnt_q <= out_cnt_q)
  `OT_ASSERT(a_b_expected, axi_rsp_i.b_valid |-> (b_cnt_q != '0))
  // Issue rules: only while draining, never after a slave error.
  `OT_ASSERT(a_issue_drain, issue |-> drain_i)
  `OT_ASSERT(a_no_aw_after_err, bus_err_q |-> !sva_aw_new)
  `OT_ASSERT(a_issue_len_legal, issue |-> ((issue_len != '0) && (issue_len <= limit_q)))
  // Buffer reads only of available entries, and never more than claimed.
  `OT_ASSERT(a_rd_en_avail, rd_en_o |-> (avail_i != '0))
  `OT_ASSERT(a_unread_le_avail, unread_q <= avail_i)
  `OT_ASSERT(a_issue_has_data, issue |-> (PTR_W'(issue_len) <= avail_free))
  `OT_ASSERT(a_pipe_bound, pipe_cnt <= 2'd2)
  `OT_ASSERT(a_skid_only_when_stalled, skid_valid_q |-> req_q.w_valid)
  // Commit and pointer.
  `OT_ASSERT(a_commit_len_legal,
             commit_o |-> ((commit_len_o != '0) && (commit_len_o <= PTR_W'(BURST_LEN))))
  `OT_ASSERT(a_wr_ptr_frozen, (bus_err_q && $past(bus_err_q)) |-> $stable(wr_ptr_q))
  `OT_ASSERT(a_wrap_sticky, ($past(wrap_q) && !$past(start_i)) |-> wrap_q)
  `OT_ASSERT(a_bus_err_sticky, ($past(bus_err_q) && !$past(start_i)) |-> bus_err_q)
  // An arm only restarts an idle writer with an empty pipeline, and never
  // while draining, which is what keeps start_i out of the issue decision.
  `OT_ASSERT(a_start_idle, start_i |-> (idle_o && (unread_q == '0) && !req_q.w_valid))
  `OT_ASSERT(a_start_not_drain, !start_i || !drain_i)

  // Trigger address.
  // The counter of W-complete bursts awaiting a response never exceeds the
  // bursts outstanding, and every response finds one.
  `OT_ASSERT(a_w_done_bound, w_done_q <= out_cnt_q)
  `OT_ASSERT(a_b_after_w_last, b_fire |-> (w_done_q != '0))
  // The trigger beat's burst is among those awaiting a response.
  `OT_ASSERT(a_trig_wait_bound, trig_wait_q <= (OutCntW + 1)'(out_cnt_q))
  `OT_ASSERT(a_trig_wait_found, (trig_wait_q == '0) || trig_found_q)
  // Valid only after an OKAY that commits the trigger beat's burst.
  `OT_ASSERT(a_trig_valid_found, !trig_valid_q || trig_found_q)
  `OT_ASSERT(a_trig_valid_rise, !trig_valid_q && !start_i |=> !trig_valid_q || $past
                                (b_of_trig && commit_o))
  `OT_ASSERT(a_trig_valid_ok, b_of_trig && commit_o |-> b_ok)
  `OT_ASSERT(a_trig_valid_sticky, trig_valid_q && !start_i |=> trig_valid_q)
  `OT_ASSERT(a_trig_addr_held, trig_found_q && !start_i |=> $stable(trig_addr_q))
  // The trigger record was dropped: the address register holds no address.
  logic sva_trig_lost_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_trig_lost_q <= 1'b0;
    end else if (start_i) begin
      sva_trig_lost_q <= 1'b0;
    end else if (trig_lost_i && !trig_found_q && !w_trig_beat) begin
      sva_trig_lost_q <= 1'b1;
    end
  end
  `OT_ASSERT(
      a_trig_addr_in_ring,
      trig_found_q && !sva_trig_lost_q && !start_i |-> (trig_addr_q - base_aligned) < ({size_beats, BeatShift'(0)}))
  `OT_ASSERT(a_trig_addr_beat_aligned, trig_addr_q[BeatShift-1:0] == '0)
  // The beat counter names the address of the burst being sent.
  `OT_ASSERT(
      a_w_addr_in_ring,
      req_q.w_valid && !fresh_q && !start_i |-> (w_addr_q - base_aligned) < ({size_beats, BeatShift'(0)}))
  // Bursts presented on AW and not yet answered on B, counted at the ports.
  logic [OutCntW:0] sva_open_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_open_q <= '0;
    end else begin
      sva_open_q <= sva_open_q + (OutCntW + 1)'(sva_aw_new) - (OutCntW + 1)'(b_fire);
    end
  end
  `OT_ASSERT(a_open_bursts_max, sva_open_q <= (OutCntW + 1)'(MAX_OUTSTANDING))
  // A W beat is presented only after its burst's AW was presented.
  `OT_ASSERT(a_w_after_aw, req_q.w_valid |-> (sva_cnt_q != '0))
  // The response that commits the trigger beat's burst sets the flag, and a
  // trigger record reported lost before any flagged beat keeps it low for
  // the capture.
  `OT_ASSERT(a_trig_valid_on_commit, b_of_trig && commit_o && !start_i |=> trig_valid_q)
  `OT_ASSERT(a_trig_valid_not_lost, sva_trig_lost_q |-> !trig_valid_q)
`endif

endmodule
