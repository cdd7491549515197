// UART receiver on the filtered line: start re-qualification at mid-bit,
// mid-bit data, parity and stop sampling on the oversample tick (at 8x a
// majority vote of the synchronized line, timed from an estimate of the start
// edge, its stop decisions one clock after their tick, a stop bit it reads
// high setting the filter, a low run too long for a glitch starting a frame
// the filter has not passed, a start an adoption defers kept on its timing),
// break and idle-gap detection, the start-edge timestamp, and a one-entry
// frame register.
`include "ot_assert.svh"

module ot_uart_rx
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned OVERSAMPLE = 16
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                tick_i,
    input  logic                line_i,
    input  logic                sync_i,
    input  logic    [  TsW-1:0] ts_i,
    input  logic                ts_clear_i,
    // The receiver reads only the framing, enable and idle-gap fields of the
    // channel settings; the rest belong to the tick generator and matcher.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ch_cfg_t             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                hit_i,
    input  logic                capture_i,
    input  logic                adopt_i,
    // At 8x: the present low run of sync_i is too long for a pulse under two
    // ticks (the channel's low-run measure); unused at 16x.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                low_long_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                frame_ready_i,
    output logic                filt_set_o,
    output logic                idle_o,
    output logic                inflight_o,
    output logic                data_done_o,
    output logic    [DataW-1:0] data_o,
    output logic                strobe_o,
    output logic                par_err_o,
    output logic                framing_o,
    output logic                brk_o,
    output logic                done_o,
    output logic                done_good_o,
    output logic                frame_valid_o,
    output frame_t              frame_o
);

  localparam int unsigned TcntW = $clog2(OVERSAMPLE);
  localparam logic [TcntW-1:0] TcntBitLast = TcntW'(OVERSAMPLE - 1);
  localparam logic [TcntW-1:0] TcntHalfLast = TcntW'(OVERSAMPLE / 2 - 1);
  localparam int unsigned BitIdxW = $bits(cfg_i.data_bits);
  localparam logic [BitIdxW-1:0] NbMax = BitIdxW'(DataBitsMax);
  localparam int unsigned IdleW = 12;
  localparam logic [IdleW-1:0] IdleMax = '1;
  // A high run passes the filter after three tick samples and one clock more.
  localparam int unsigned RunW = 2;
  localparam logic [RunW-1:0] HighTicksMax = RunW'(3);

  typedef enum logic [2:0] {
    RX_HUNT       = 3'd0,
    RX_START      = 3'd1,
    RX_DATA       = 3'd2,
    RX_PARITY     = 3'd3,
    RX_STOP1      = 3'd4,
    RX_STOP2      = 3'd5,
    RX_BREAK_WAIT = 3'd6,
    RX_LINE_WAIT  = 3'd7
  } rx_state_e;

  // ---------------------------------------------- registers and next values
  rx_state_e               state_q;
  rx_state_e               state_d;
  logic      [  TcntW-1:0] tcnt_q;
  logic      [  TcntW-1:0] tcnt_d;
  logic      [BitIdxW-1:0] bit_idx_q;
  logic      [BitIdxW-1:0] bit_idx_d;
  logic      [  DataW-1:0] data_q;
  logic      [  DataW-1:0] data_d;
  logic                    ones_odd_q;  // parity of the data bits so far
  logic                    ones_odd_d;
  logic                    any_one_q;  // some data or parity bit was 1
  logic                    any_one_d;
  logic                    par_err_q;
  logic                    par_err_d;
  logic                    stop1_err_q;  // first stop bit low, not a break
  logic                    hit_q;  // matcher hit taken in the strobe cycle
  logic                    capt_q;  // the strobe came while capturing
  logic                    data_done_q;
  logic      [  IdleW-1:0] idle_ticks_q;
  logic      [  IdleW-1:0] idle_ticks_d;
  logic                    gap_q;
  logic                    sync_prev_q;
  logic      [   RunW-1:0] high_ticks_q;  // tick samples of the present high run of sync_i
  logic      [   RunW-1:0] high_ticks_d;
  logic                    high_early_q;  // the high run began before its first tick sample
  logic                    edge_lock_q;  // edge_ts_q is taken; no edge replaces it yet
  logic      [    TsW-1:0] edge_ts_q;
  logic      [    TsW-1:0] start_ts_q;
  logic                    edge_stale_q;  // edge_ts_q was taken before the time base restarted
  logic                    frame_stale_q;  // the current frame started on such an edge
  logic                    frame_valid_q;
  frame_t                  frame_q;

  // ------------------------------------------ decoded events, record fields
  logic                    samp_val;  // the sample value of the current tick
  logic                    samp_late;  // at 8x: the next clock sample decides this vote
  logic      [  TcntW-1:0] start_tcnt;  // tcnt loaded on the HUNT->START cycle
  logic                    long_ready;  // at 8x: a long start may come in this cycle
  logic                    start_data;  // at 8x: this start is a long one straight to DATA
  logic                    start_req;  // a new start is due in this cycle
  logic                    start_hold;  // an adoption holds this cycle's start
  logic                    start_place;  // this cycle places a start: samples, timestamp, gap
  logic                    start_to_data;  // the start in this cycle goes straight to DATA
  logic                    defer_q;  // at 8x: a deferred start's timing runs on in tcnt
  logic                    long_alt_q;  // at 8x: a long start keeps its start edge in reserve
  logic      [  TcntW-1:0] alt_tcnt;  // at 8x: tcnt where its re-qualification turns to that edge
  logic                    requal_high;  // the re-qualification reads 1, settled at its tick
  logic                    requal_alt;  // at 8x: that reading turns a long start to its start edge
  logic                    defer_begin;  // at 8x: this adoption cycle defers a start
  logic                    defer_run;  // at 8x: a deferred start is pending in this cycle
  logic                    start_firm;  // at 8x: a start straight to DATA, which nothing defers
  rx_state_e               time_state;  // the state whose tick rules tcnt follows
  logic                    gap_cond;  // the idle-gap condition of the present count
  logic                    gap_at_start;  // the gap flag a start in this cycle latches
  logic                    tick_bit_last;
  logic                    tick_half_last;
  logic                    tick_last;
  logic                    start_detect;
  logic                    false_start;
  logic                    requal_sample;
  logic                    requal_fail;
  logic                    bit_sample;
  logic                    last_bit;
  logic                    par_sample;
  logic                    stop_tick;  // a first or second stop sample tick
  logic                    stop_due;  // the stop decision cycle: the tick, or at 8x the next cycle
  logic                    stop_val;  // the stop sample in that cycle
  logic                    stop1_sample;
  logic                    stop2_sample;
  logic                    stop_end;  // the frame ends in this stop decision
  logic                    brk_now;
  logic                    stop_to_hunt;
  logic                    stop_set;  // at 8x: a completion read high on a low filtered line
  logic                    par_en;
  logic                    par_odd;
  logic      [BitIdxW-1:0] last_bit_idx;
  logic      [  IdleW-1:0] idle_thresh;
  logic                    edge_load;
  logic                    high_run_passed;
  logic                    rec_par_err;
  logic                    rec_framing;
  logic                    rec_brk;
  logic                    rec_trigger;
  logic                    rec_capt;
  logic                    drop_frame;
  frame_t                  frame_d;
  // A sample whose vote the next clock sample decides is taken at its tick
  // and settled in the next cycle (late_fix_q), from that cycle's sync_i.
  logic                    late_sample;
  logic                    late_fix_q;
  logic                    late_start_q;  // the settled sample is the start re-qualification
  logic                    late_par_q;  // the settled sample is the parity bit
  logic      [BitIdxW-1:0] late_idx_q;  // else the data bit at this index
  logic                    late_data;
  logic                    late_false_start;
  logic      [  DataW-1:0] data_late;  // data_q with the settled bit

  // The channel clamps its settings when it adopts them, so data_bits is
  // 5..9 here; parity code 3 reads as none.
  assign last_bit_idx = cfg_i.data_bits - BitIdxW'(1);
  assign par_en = (cfg_i.parity == PAR_EVEN) || (cfg_i.parity == PAR_ODD);
  assign par_odd = (cfg_i.parity == PAR_ODD);
  assign idle_thresh = IdleW'(cfg_i.idle_gap) << TcntW;

  // ---------------------------------------------------------- sample value
  // At 16x the sample point lies eight ticks from either bit edge, which
  // absorbs the shift a short pulse next to an edge gives the filter's flip.
  // At 8x it would not: there each sample is the majority of five tick
  // samples of the synchronized line (this tick's and the four before it),
  // and the frame's timing is placed for the start edge the edge register
  // takes, or, where that edge lies in the previous frame's last stop bit,
  // for the first falling edge after it.
  if (OVERSAMPLE == 8) begin : g_vote
    localparam int unsigned HistW = 4;
    // The ages count to 15: the estimate reads them capped at a bit's 7
    // ticks, the long start the next age whole, so that the edge it follows
    // is exact however far before it the raw start edge lies.
    localparam int unsigned AgeW = TcntW + 1;
    localparam int unsigned VoteW = 3;
    localparam int unsigned Votes = HistW + 1;
    // A run of three votes can begin at the oldest, second or third vote.
    localparam int unsigned RunLen = 3;
    localparam int unsigned RunStarts = Votes - RunLen + 1;
    localparam logic [AgeW-1:0] AgeMax = '1;
    localparam logic [AgeW-1:0] AgeCap = AgeW'(OVERSAMPLE - 1);
    // An edge more than this many ticks before the flip may be a low pulse's
    // just before the real edge: the samples move towards the flip, ...
    localparam logic [AgeW-1:0] FlipAgeMax = AgeW'(4);
    // ... but at most this many ticks, as the flip also comes late behind a
    // high pulse early in the start bit. For a start edge on the last stop
    // sample tick or the tick after it, the next edge is taken at most as
    // many ticks later, for the same reason.
    localparam logic [AgeW-1:0] LateMax = AgeW'(2);
    // The largest estimate, which the lead of 3 at HALF-1 holds.
    localparam logic [AgeW-1:0] EstMax = AgeCap - LateMax;
    // On a clean line the filter flips this many ticks after the raw edge.
    localparam logic [AgeW-1:0] FilterDelay = AgeW'(2);
    // The lead is est_age - FilterDelay, -2..3 ticks. A negative lead loads
    // tcnt that many ticks short of a full bit count (OS + lead): START then
    // counts up through OS-1, wraps to 0 like any bit count and reaches
    // HALF-1 after HALF - lead ticks, the same as for a lead of 0..3.
    localparam logic [TcntW-1:0] TcntLeadMax = TcntW'(EstMax - FilterDelay);
    localparam logic [TcntW-1:0] TcntLeadWrap = TcntW'(OVERSAMPLE - int'(FilterDelay));
    localparam logic [VoteW-1:0] VoteMajority = VoteW'(3);
    // A bare majority: the minority's count of two, or the majority's three.
    localparam logic [VoteW-1:0] VoteMinority = VoteW'(Votes) - VoteMajority;
    // The samples lie at most LateMax ticks after the bound edge.
    localparam int unsigned ShiftW = 2;
    // A long start placed for an edge this many ticks back has passed its
    // re-qualification tick and goes straight to DATA.
    localparam logic [AgeW-1:0] RequalAge = AgeW'(OVERSAMPLE / 2 + FilterDelay);
    // A long start arms on the third tick of its low run: the run's edge is
    // this many ticks back.
    localparam logic [AgeW-1:0] RunArmAge = AgeW'(2);
    // A high pulse on the third to fifth tick samples of a start bit ends on
    // a falling edge whose first tick lies this many ticks after the start
    // bit's own.
    localparam logic [AgeW-1:0] PulseEndAge = AgeW'(5);

    logic [    HistW-1:0] hist_q;  // previous tick samples, [0] newest
    logic [    HistW-1:0] phist_q;  // the clock sample before each of them
    logic [RunStarts-2:0] nhist_q;  // the clock sample after hist_q[1] ([1]) and hist_q[0]
    logic                 tick_prev_q;  // a tick in the previous cycle
    logic                 after_newest;  // the clock sample after hist_q[0]
    logic [     AgeW-1:0] age_q;  // ticks since the raw start edge, saturating at 15
    logic [     AgeW-1:0] age_d;
    logic [     AgeW-1:0] next_age_q;  // ticks since the next edge (else the start edge), to 15
    logic [     AgeW-1:0] next_age_d;
    logic [     AgeW-1:0] age_cap;  // the ages capped at AgeCap, for the estimate
    logic [     AgeW-1:0] next_age_cap;
    logic [     AgeW-1:0] age_late;  // age_cap - LateMax, at least 0
    logic [     AgeW-1:0] long_base;  // ticks since the edge a long start follows
    logic [     AgeW-1:0] place_bound;  // the bound age of a start placed in this cycle
    logic [     AgeW-1:0] base_age;  // ticks since the edge the samples follow
    logic [     AgeW-1:0] bound_age;  // ticks since the edge they stay at most LateMax after
    logic [     AgeW-1:0] bound_late;  // bound_age - LateMax, at least 0
    logic [     AgeW-1:0] est_min;  // the estimate at least: max(FlipAgeMax, bound_late)
    logic [     AgeW-1:0] est_age;  // ticks since the edge the samples are placed for
    logic [    VoteW-1:0] vote_ones;
    logic                 vote_major;
    logic [    Votes-1:0] votes;  // oldest first: [0] is hist_q[3], [4] this tick's sample
    logic [RunStarts-1:0] votes_prev;  // the clock sample before votes[j]
    logic [RunStarts-2:0] votes_next;  // the clock sample after votes[j+2], older runs
    logic                 vote_bare;
    logic [RunStarts-1:0] run_bare;  // a bare run begins at votes[j]
    logic                 run_unsupported;  // one that ends before this tick's vote
    logic                 run_newest;  // one that ends on this tick's vote
    logic                 raw_edge;
    logic                 edge_new_q;  // the start edge register loaded, no tick took it yet
    logic                 next_fall;  // a falling edge on a high filtered line, locked
    logic                 next_wait_q;  // no next edge taken since the start edge loaded
    logic                 next_new_q;  // the next edge fell, no tick took it yet
    logic                 next_edge;  // this tick takes the next edge
    logic                 ref_stop_tick;  // the frame's stop reference tick
    logic [   ShiftW-1:0] ref_shift_q;  // ticks its samples lie after its bound edge
    logic [   ShiftW-1:0] ref_shift_d;
    logic                 ref_passed_q;  // the stop reference tick has come in this frame
    logic                 stop_recent_q;  // no tick since the stop reference tick
    logic                 stop_gap_q;  // sync high on that tick or the tick after it
    logic                 in_frame;  // a frame past its start bit
    logic                 edge_in_frame_q;  // the start edge came before the stop reference
    logic                 edge_at_stop_q;  // it came on that tick or the tick after it
    logic [     AgeW-1:0] place_age;  // the edge age a start in this cycle is placed for
    logic                 long_seen_q;  // the low run was long in a cycle since the last tick
    logic                 long_start_q;  // armed on the last tick: a long start may come
    logic                 long_start_d;
    logic                 long_arm;
    logic                 long_refused;  // a long start to DATA whose start bit sampled high
    logic                 long_exact;  // the edge the long start follows lies within the bit count
    logic                 long_alt_now;  // a long start placed now keeps its start edge in reserve
    logic                 long_alt_d;
    logic                 defer_d;
    logic                 gap_early_q;  // the gap condition where a clean flip would come

    // The raw start edge is the one the edge register takes (a falling edge
    // after a high run the filter passes); the age counts from its first
    // tick, whatever that tick samples, since a high pulse can cover the
    // edge's first tick samples. A low pulse at the end of a stop bit, with
    // the next frame right behind it, is such an edge too: the high run
    // after the pulse is too short to unlock the register, so the real start
    // edge falls while it is locked, on a high filtered line. The next age
    // counts from the first tick of the first such edge after the start edge.
    assign raw_edge  = edge_load || edge_new_q;
    assign next_fall = !sync_i && sync_prev_q && line_i && !edge_load;
    assign next_edge = next_wait_q && (next_fall || next_new_q);

    always_comb begin
      age_d      = age_q;
      next_age_d = next_age_q;
      if (tick_i) begin
        if (raw_edge) begin
          age_d = '0;
        end else if (age_q != AgeMax) begin
          age_d = age_q + AgeW'(1);
        end
        if (raw_edge || next_edge) begin
          next_age_d = '0;
        end else if (next_age_q != AgeMax) begin
          next_age_d = next_age_q + AgeW'(1);
        end
      end
    end

    // Where the start edge lies against the previous frame's stop bit,
    // judged at its first tick. The reference is the last stop sample tick
    // of that frame placed for its bound edge (the next edge behind a stop
    // pulse, else its start edge): a frame whose samples lie later, by the
    // estimate's moves towards the flip or towards the next edge, is a frame
    // with a high pulse in its start bit as often as not, and its placed
    // stop sample would put the next frame's start edge into its stop bit.
    // Before the reference, in a frame past its start bit, the edge is a
    // pulse in the stop bit, or the edge of a sender fast by two ticks a
    // frame.
    assign ref_stop_tick = tick_i && !ref_passed_q && (tcnt_q == TcntBitLast - ref_shift_q) &&
        ((state_q == RX_STOP2) || ((state_q == RX_STOP1) && !cfg_i.two_stop));
    assign in_frame = ((state_q == RX_DATA) || (state_q == RX_PARITY) || (state_q == RX_STOP1) ||
                       (state_q == RX_STOP2)) && !ref_passed_q;
    assign ref_shift_d = ShiftW'(place_bound - place_age);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hist_q          <= '1;
        phist_q         <= '1;
        nhist_q         <= '1;
        tick_prev_q     <= 1'b0;
        age_q           <= AgeMax;
        next_age_q      <= AgeMax;
        edge_new_q      <= 1'b0;
        next_wait_q     <= 1'b0;
        next_new_q      <= 1'b0;
        stop_recent_q   <= 1'b0;
        stop_gap_q      <= 1'b0;
        ref_shift_q     <= '0;
        ref_passed_q    <= 1'b0;
        edge_in_frame_q <= 1'b0;
        edge_at_stop_q  <= 1'b0;
      end else begin
        if (tick_i && raw_edge) begin
          edge_new_q <= 1'b0;
        end else if (edge_load) begin
          edge_new_q <= 1'b1;
        end
        if (edge_load) begin
          next_wait_q <= 1'b1;
        end else if (tick_i && next_edge) begin
          next_wait_q <= 1'b0;
        end
        if (edge_load || (tick_i && next_edge)) begin
          next_new_q <= 1'b0;
        end else if (next_fall && next_wait_q) begin
          next_new_q <= 1'b1;
        end
        // The clock sample after a tick sample is the next cycle's sync,
        // which may carry the next tick itself.
        tick_prev_q <= tick_i;
        if (tick_prev_q) begin
          nhist_q[0] <= sync_i;
        end
        if (tick_i) begin
          nhist_q[1]    <= after_newest;
          hist_q        <= {hist_q[HistW-2:0], sync_i};
          phist_q       <= {phist_q[HistW-2:0], sync_prev_q};
          stop_recent_q <= ref_stop_tick;
          if (ref_stop_tick) begin
            stop_gap_q <= sync_i;
          end else if (stop_recent_q) begin
            stop_gap_q <= stop_gap_q || sync_i;
          end
        end
        if (tick_i && raw_edge) begin
          edge_at_stop_q  <= ref_stop_tick || stop_recent_q;
          edge_in_frame_q <= in_frame && !ref_stop_tick && !stop_recent_q;
        end else if (edge_load) begin
          edge_in_frame_q <= 1'b0;
          edge_at_stop_q  <= 1'b0;
        end
        if (start_place) begin
          ref_shift_q  <= ref_shift_d;
          ref_passed_q <= 1'b0;
        end else if (ref_stop_tick) begin
          ref_passed_q <= 1'b1;
        end
        age_q      <= age_d;
        next_age_q <= next_age_d;
      end
    end

    // The samples follow the next edge when the start edge came inside the
    // previous frame and the line was high again on its stop reference
    // tick or the tick after it (the end of a stop bit after a low pulse);
    // the next edge, but at most LateMax ticks after the start edge, when it
    // came inside the frame otherwise, or on that tick or the tick after it;
    // else the start edge. With no next edge all three follow the start
    // edge. The estimate is the followed edge's age, at most
    // FlipAgeMax, so that the samples move towards the flip from an edge
    // long before it, but by no more than to LateMax ticks after the next
    // edge (first case) or the start edge (the others).
    assign age_cap = (age_q > AgeCap) ? AgeCap : age_q;
    assign next_age_cap = (next_age_q > AgeCap) ? AgeCap : next_age_q;
    assign age_late = (age_cap > LateMax) ? (age_cap - LateMax) : '0;

    always_comb begin
      if (edge_in_frame_q && stop_gap_q) begin
        base_age  = next_age_cap;
        bound_age = next_age_cap;
      end else if (edge_in_frame_q || edge_at_stop_q) begin
        base_age  = (next_age_cap > age_late) ? next_age_cap : age_late;
        bound_age = age_cap;
      end else begin
        base_age  = age_cap;
        bound_age = age_cap;
      end
    end

    assign bound_late = (bound_age > LateMax) ? (bound_age - LateMax) : '0;
    assign est_min = (bound_late > FlipAgeMax) ? bound_late : FlipAgeMax;
    assign est_age = (base_age < est_min) ? base_age : est_min;

    always_comb begin
      for (int j = 0; j < HistW; j++) begin
        votes[j] = hist_q[HistW-1-j];
      end
      votes[Votes-1] = sync_i;
      for (int j = 0; j < RunStarts; j++) begin
        votes_prev[j] = phist_q[HistW-1-j];
      end
      votes_next[0] = nhist_q[1];
      votes_next[1] = after_newest;
    end

    assign after_newest = tick_prev_q ? sync_i : nhist_q[0];

    assign vote_ones = VoteW'(sync_i) + VoteW'(hist_q[0]) + VoteW'(hist_q[1]) +
        VoteW'(hist_q[2]) + VoteW'(hist_q[3]);
    assign vote_major = (vote_ones >= VoteMajority);
    assign vote_bare = (vote_ones == VoteMajority) || (vote_ones == VoteMinority);

    // Three votes of one level win only when that level also held on the
    // clock before the first of them, on the clock after the last, or on a
    // fourth vote: a pulse under two ticks that covers three tick samples
    // starts on the first one's clock and ends on the third one's, so it
    // never outvotes the bit. For a run that ends on this tick's vote the
    // clock after it is the next cycle's sync_i.
    always_comb begin
      for (int j = 0; j < RunStarts; j++) begin
        run_bare[j] = vote_bare && (votes[j] == vote_major) && (votes[j+1] == vote_major) &&
            (votes[j+2] == vote_major) && (votes_prev[j] != vote_major);
      end
      for (int j = 0; j < RunStarts - 1; j++) begin
        run_bare[j] = run_bare[j] && (votes_next[j] != vote_major);
      end
    end

    assign run_unsupported = |run_bare[RunStarts-2:0];
    assign run_newest = run_bare[RunStarts-1];
    assign samp_val = run_unsupported ? !vote_major : vote_major;
    assign samp_late = run_newest;

    // Every stop sample is decided one clock after its tick, settled or not,
    // so that the strobe and the trigger keep one fixed latency at 8x.
    logic stop_due_q;
    logic stop_vote_q;
    logic stop_late_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stop_due_q  <= 1'b0;
        stop_vote_q <= 1'b1;
        stop_late_q <= 1'b0;
      end else begin
        stop_due_q <= stop_tick;
        if (stop_tick) begin
          stop_vote_q <= samp_val;
          stop_late_q <= samp_late;
        end
      end
    end

    assign stop_due = stop_due_q;
    assign stop_val = stop_late_q ? sync_i : stop_vote_q;
    // After a 0 bit, a pulse under two ticks in the stop bit can leave the
    // filter's count short of the high level that the vote reads (in a stop
    // bit of seven tick samples it never gets there); the completion sets
    // the filter so that the receiver hunts on a high line and the next
    // start edge flips it like any other.
    assign stop_set = stop_end && stop_val && !line_i;

    // ------------------------------------------------------- long start
    // The filter passes a low level after three of its tick samples; a high
    // pulse under two ticks on the middle three of a seven-sample start bit
    // leaves two on either side, and with data bit 0 high the filter never
    // passes that start bit. One of its two low runs then lasts over three
    // tick periods, which the low-run measure calls long and no pulse under
    // two ticks is. On a run the line keeps, the filter flips no later than
    // the first tick after the run turns long, so a start armed on that
    // tick comes, in the next cycle on a still-high filtered line, only for
    // a run that ended first. It is placed for the start bit's own edge
    // without the flip's bounds: the run, not the flip, proves the start
    // bit. The arm needs the edge register locked: a low run that began
    // while the channel was disabled left it unlocked, and is no start bit.
    // The start comes in the cycle after the arm, or is deferred from it
    // like any other.
    assign long_arm = tick_i && (state_q == RX_HUNT) && cfg_i.enable && !defer_q &&
        !start_place && edge_lock_q && (low_long_i || long_seen_q);
    assign long_start_d = long_arm;
    // A start on a high filtered line can only be a long start. The arm
    // comes on the third tick of the long run, which began on the start
    // bit's own edge or at the end of the pulse on its third to fifth tick
    // samples. The next age, whole, counts from the start bit's edge in
    // every case but one:
    // - behind a clean stop bit, a run on the start edge: no next edge, the
    //   next age is the age;
    // - behind a low pulse in the previous stop bit, whose edge the register
    //   took, the start bit's edge is the next edge: the run began on it, or
    //   at the pulse's end, a third edge, seven ticks after it;
    // - behind a clean stop bit, a run that began at the pulse's end: that
    //   end is the next edge, and the start bit's edge is the start edge,
    //   five ticks before it.
    // A stop pulse five ticks before the start bit's edge, with the run on
    // that edge, gives the same ages as the last case. Such a start is
    // placed for the next edge with the start edge kept in reserve. For a
    // start bit on the next edge its re-qualification votes the start bit's
    // pulse and two low samples, a bare run voted 0; for one on the start
    // edge it votes five samples of data bit 0, which is high where the
    // filter has not passed the start bit: a 1 there turns the frame to the
    // start edge.
    assign long_base = next_age_q;
    assign long_exact = (long_base <= AgeCap);
    assign place_age = line_i ? long_base : est_age;
    assign place_bound = line_i ? long_base : bound_age;
    assign start_data = line_i && (long_base >= RequalAge);
    // Past its re-qualification tick, the start bit's own sample at Y + 6
    // must have been low. For an edge seven ticks back that is the tick
    // before the arming one, which the long run itself covers; for six it
    // is the arming tick, after which the run may have ended.
    assign long_refused = (long_base == RequalAge) && hist_q[0];
    assign long_ready = long_start_q && long_exact && !long_refused;
    assign long_alt_now = line_i && (long_base == RunArmAge) && (age_q == RunArmAge + PulseEndAge);
    // Kept from the cycle that places the start to its re-qualification,
    // in START or in a deferral.
    assign long_alt_d = start_place ? long_alt_now :
        (long_alt_q && !requal_sample && ((state_d == RX_START) || defer_d));
    assign requal_alt = requal_high && long_alt_q;
    // The re-qualification tick on the next edge is tick 11 of the start
    // edge, five past its own re-qualification tick.
    assign alt_tcnt = TcntW'(PulseEndAge);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        long_alt_q <= 1'b0;
      end else begin
        long_alt_q <= long_alt_d;
      end
    end

    // ------------------------------------------------------ deferred start
    // An adoption cycle starts no frame. The start it holds is placed there
    // as it would have started, and its timing runs on in tcnt, counted as
    // START counts it, until a cycle without an adoption starts it; the
    // re-qualification, if its tick comes first, is taken in HUNT and starts
    // the frame straight to DATA. That cycle, like a long start to DATA, is
    // not an idle point, so no adoption holds a start whose start bit is
    // already qualified.
    assign defer_begin = start_req && start_hold;
    assign defer_run = defer_q && (state_q == RX_HUNT) && cfg_i.enable;
    assign defer_d = defer_begin || (defer_run && !start_detect && !false_start);
    assign start_firm = (state_q == RX_HUNT) && cfg_i.enable &&
        ((defer_run && tick_half_last) || (!defer_q && line_i && long_ready && start_data));
    assign time_state = defer_run ? RX_START : state_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        defer_q <= 1'b0;
      end else begin
        defer_q <= defer_d;
      end
    end
    // A start later than a clean start bit's flip (delayed by a pulse in
    // the start bit, or a long start) takes the gap flag as it stood after
    // the start edge's third tick, so that the start bit's ticks before it
    // do not count as idle. It is loaded in every state: a start edge in
    // the previous frame's stop bit has its third tick there, where the
    // count is still 0 from that frame's start.
    assign gap_at_start = (age_q > FilterDelay) ? gap_early_q : gap_cond;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        long_seen_q  <= 1'b0;
        long_start_q <= 1'b0;
        gap_early_q  <= 1'b0;
      end else begin
        long_seen_q  <= !tick_i && (long_seen_q || low_long_i);
        long_start_q <= long_start_d;
        if (tick_prev_q && (age_q == FilterDelay)) begin
          gap_early_q <= gap_cond;
        end
      end
    end

    // The flip takes three low tick samples after a high run the filter
    // passes, so on a clean line the age is at least FilterDelay. A low
    // pulse before the edge leaves the filter short, and the first start edge
    // after an enable is taken whatever the filter had counted before it: a
    // start can then come at an estimate age of 0 or 1, and a negative lead
    // places the samples for that edge. A long start to DATA counts the
    // ticks after the re-qualification tick.
    always_comb begin
      if (start_data) begin
        start_tcnt = TcntW'(long_base - RequalAge);
      end else if (place_age >= FilterDelay) begin
        start_tcnt = TcntW'(place_age - FilterDelay);
      end else begin
        start_tcnt = TcntLeadWrap + TcntW'(place_age);
      end
    end

`ifndef SYNTHESIS
    // The next age restarts with the age, so it is never older.
    `OT_ASSERT(a_next_age_newer, next_age_q <= age_q)
    `OT_ASSERT(a_next_new_waits, next_new_q |-> next_wait_q)
    `OT_ASSERT(a_edge_place_one, !(edge_in_frame_q && edge_at_stop_q))
    `OT_ASSERT(a_est_age_range, est_age <= EstMax && est_age <= base_age)
    `OT_ASSERT(a_ref_shift_range, bound_age - est_age <= LateMax)
    `OT_ASSERT(a_place_shift_range,
               start_place |-> place_age <= place_bound && place_bound - place_age <= LateMax)
    // The stop reference comes once per frame, on or before its last stop sample tick.
    `OT_ASSERT(
        a_ref_before_stop,
        stop_tick && (state_q == RX_STOP2 || !cfg_i.two_stop) |-> ref_passed_q || ref_stop_tick)
    // Without a next edge every place of the start edge gives its estimate.
    `OT_ASSERT(a_est_age_plain, next_age_q == age_q |-> base_age == age_cap && long_base == age_q)
    `OT_ASSERT(a_age_at_start,
               start_place |-> start_tcnt <= TcntLeadMax || start_tcnt >= TcntLeadWrap)
    `OT_ASSERT(a_tcnt_start,
               state_q == RX_START |-> tcnt_q <= TcntHalfLast || tcnt_q >= TcntLeadWrap)
    `OT_ASSERT(a_hist_hold_off_tick,
               !tick_i |=> $stable(hist_q) && $stable(phist_q) && $stable(age_q))
    `OT_ASSERT(a_next_hold_off_tick,
               !tick_i |=> $stable(next_age_q) && $stable(stop_recent_q) && $stable(stop_gap_q))
    // A clock sample after a tick sample is taken only in the cycle after a tick.
    `OT_ASSERT(a_nhist_hold, !tick_i && !tick_prev_q |=> $stable(nhist_q))
    // The start edge's place is decided only on the tick of its first tick sample.
    `OT_ASSERT(
        a_edge_place_at_tick,
        !(tick_i && raw_edge) && !edge_load |=> $stable(edge_in_frame_q) && $stable(edge_at_stop_q))
    // Four or five votes of one level always decide; only a bare majority
    // can be overturned or left to the next clock sample, and at most one
    // run of three exists among five votes.
    `OT_ASSERT(a_vote_clear, !vote_bare |-> samp_val == vote_major && !samp_late)
    `OT_ASSERT(a_vote_overturn, samp_val != vote_major |-> vote_bare && run_unsupported)
    `OT_ASSERT(a_vote_one_run, $onehot0(run_bare))
    `OT_ASSERT(a_vote_late_major, samp_late |-> samp_val == vote_major)
    // The decision cycle follows its tick, in the same stop state, with the
    // tick count wrapped; no tick there can be a sample tick.
    `OT_ASSERT(a_stop_due_after_tick, stop_due_q |-> $past(stop_tick))
    `OT_ASSERT(a_stop_due_state,
               stop_due_q |-> tcnt_q == '0 && (state_q == RX_STOP1 || state_q == RX_STOP2))
    `OT_ASSERT(a_stop_due_no_tick_event, stop_due_q |-> !stop_tick)
    // A start placed on a high filtered line is a long start armed on the
    // last tick; to DATA only past its re-qualification tick, with that
    // tick's sample low.
    `OT_ASSERT(a_long_start_armed, start_place && line_i |-> long_start_q && long_exact)
    `OT_ASSERT(a_long_start_one, long_start_q |-> $past(tick_i))
    `OT_ASSERT(a_long_data_requal,
               start_place && start_data |->
               !((long_base == RequalAge) ? hist_q[0] : hist_q[1]) && start_tcnt <= 1)
    // A long start straight to DATA is never deferred, and a deferred
    // start's timing stays within START's count until the frame starts.
    `OT_ASSERT(a_long_data_firm, start_req && start_data |-> start_detect)
    `OT_ASSERT(a_defer_hunt, defer_q |-> state_q == RX_HUNT)
    `OT_ASSERT(a_defer_tcnt, defer_run |-> tcnt_q <= TcntHalfLast || tcnt_q >= TcntLeadWrap)
    `OT_ASSERT(a_defer_begin_place, defer_begin |-> start_place && !start_detect && !start_firm)
    `OT_ASSERT(a_firm_starts, start_firm && !false_start |-> start_detect)
    `OT_ASSERT(a_long_seen_clears, tick_i |=> !long_seen_q)
    // The start edge is kept in reserve only for a long start to START,
    // until its re-qualification; turning to it goes to DATA on the start
    // edge's count, bit index 0.
    `OT_ASSERT(a_long_alt_pending, long_alt_q |-> state_q == RX_START || defer_q)
    `OT_ASSERT(a_long_alt_placed, start_place && long_alt_now |-> long_start_q && !start_data)
    `OT_ASSERT(a_long_alt_data,
               requal_alt |=> state_q == RX_DATA && tcnt_q == alt_tcnt && bit_idx_q == '0)
`endif
  end else begin : g_line
    assign samp_val     = line_i;
    assign samp_late    = 1'b0;
    assign start_tcnt   = '0;
    assign stop_due     = stop_tick;
    assign stop_val     = samp_val;
    // The stop sample is the filtered line itself.
    assign stop_set     = 1'b0;
    // The start bit leaves the filter room for any pulse under two ticks.
    assign long_ready   = 1'b0;
    assign start_data   = 1'b0;
    // A start an adoption holds comes once the line is still low after it,
    // counted from that cycle like any start.
    assign defer_q      = 1'b0;
    assign long_alt_q   = 1'b0;
    assign alt_tcnt     = '0;
    assign requal_alt   = 1'b0;
    assign defer_begin  = 1'b0;
    assign defer_run    = 1'b0;
    assign start_firm   = 1'b0;
    assign time_state   = state_q;
    assign gap_at_start = gap_cond;

`ifndef SYNTHESIS
    `OT_ASSERT(a_tcnt_start, state_q == RX_START |-> tcnt_q <= TcntHalfLast)
`endif
  end

  assign tick_bit_last = tick_i && (tcnt_q == TcntBitLast);
  assign tick_half_last = tick_i && (tcnt_q == TcntHalfLast);
  // An adoption cycle starts no frame, so a frame starts and ends under one
  // set of settings; at 16x a line still low in the next cycle starts it
  // then, at 8x the deferred start is placed where it was held. A start
  // straight to DATA is not at an idle point, where no adoption comes.
  assign start_req = (state_q == RX_HUNT) && cfg_i.enable && !defer_q && (!line_i || long_ready);
  assign start_hold = adopt_i && !start_firm;
  assign start_detect = (start_req || (defer_run && !false_start)) && !start_hold;
  assign start_place = (start_detect && !defer_q) || defer_begin;
  assign start_to_data = defer_q ? requal_sample : start_data;
  assign requal_sample = (time_state == RX_START) && tick_half_last;
  // A re-qualification left to the next clock sample goes on to DATA and
  // turns into a false start there if that sample is high. At 8x a long
  // start's 1 turns to the start edge it kept instead (requal_alt).
  assign requal_high = requal_sample && samp_val && !samp_late;
  assign requal_fail = requal_high && !long_alt_q;
  assign late_false_start = late_fix_q && late_start_q && sync_i;
  assign false_start = requal_fail || late_false_start;
  assign bit_sample = (state_q == RX_DATA) && tick_bit_last;
  assign last_bit = (bit_idx_q == last_bit_idx);
  assign par_sample = (state_q == RX_PARITY) && tick_bit_last;
  assign stop_tick = ((state_q == RX_STOP1) || (state_q == RX_STOP2)) && tick_bit_last;
  assign stop1_sample = (state_q == RX_STOP1) && stop_due;
  assign stop2_sample = (state_q == RX_STOP2) && stop_due;
  // A break is a frame of zeros with the stop sample low as well.
  assign brk_now = !any_one_q && !stop_val;
  assign stop_end = (stop1_sample && (brk_now || !cfg_i.two_stop)) || stop2_sample;
  // A completed frame hunts again on a high stop sample; at 8x a low
  // filtered line is set high in that cycle (stop_set).
  assign stop_to_hunt = stop_val;

  // ------------------------------------------------------------ bit timing
  // tcnt counts ticks within the current half bit (START) or bit, and wraps
  // on the sampling tick. It rests at 0 while hunting or waiting for the line,
  // starts the frame at the 8x lead (0 at 16x), and in BREAK_WAIT a low
  // sample restarts the idle bit time. A negative 8x lead starts START's
  // count above HALF-1, and it wraps at OS-1 on its way there. A tick in an
  // 8x first-stop decision cycle counts towards the second stop bit only.
  // A deferred start's count runs on in HUNT by START's rules.
  assign tick_last = (time_state == RX_START) ? tick_half_last : tick_bit_last;

  always_comb begin
    tcnt_d = tcnt_q;
    if (start_place) begin
      tcnt_d = start_tcnt;
    end else if (((state_q == RX_HUNT) && !defer_run) || (state_q == RX_LINE_WAIT) ||
                 late_false_start || stop_end) begin
      tcnt_d = '0;
    end else if (tick_i) begin
      if (requal_alt) begin
        tcnt_d = alt_tcnt;
      end else if (tick_last || tick_bit_last || ((state_q == RX_BREAK_WAIT) && !line_i)) begin
        tcnt_d = '0;
      end else begin
        tcnt_d = tcnt_q + TcntW'(1);
      end
    end
  end

  // --------------------------------------------------------- state machine
  always_comb begin
    state_d = state_q;
    case (state_q)
      // Level-sensitive start detection: the filter has already removed
      // short pulses, and a start edge that came just before the previous
      // stop sample is not lost.
      // A disabled channel waits for a high line instead, so that once
      // enabled its first frame starts on a real falling edge, never in the
      // middle of a low stretch.
      RX_HUNT: begin
        if (start_detect) begin
          state_d = start_to_data ? RX_DATA : RX_START;
        end else if (!cfg_i.enable && !line_i) begin
          state_d = RX_LINE_WAIT;
        end
      end
      RX_START: begin
        if (tick_last) begin
          state_d = requal_fail ? RX_HUNT : RX_DATA;
        end
      end
      // A re-qualification settled high in the first DATA cycle is a false
      // start; no sample tick can come in that cycle.
      RX_DATA: begin
        if (late_false_start) begin
          state_d = RX_HUNT;
        end else if (tick_last && last_bit) begin
          state_d = par_en ? RX_PARITY : RX_STOP1;
        end
      end
      RX_PARITY: begin
        if (tick_last) begin
          state_d = RX_STOP1;
        end
      end
      RX_STOP1: begin
        if (stop1_sample) begin
          if (brk_now) begin
            state_d = RX_BREAK_WAIT;
          end else if (cfg_i.two_stop) begin
            state_d = RX_STOP2;
          end else begin
            state_d = stop_to_hunt ? RX_HUNT : RX_LINE_WAIT;
          end
        end
      end
      RX_STOP2: begin
        if (stop2_sample) begin
          state_d = stop_to_hunt ? RX_HUNT : RX_LINE_WAIT;
        end
      end
      // One record per break: wait for a full bit time of high line.
      RX_BREAK_WAIT: begin
        if (tick_last && line_i) begin
          state_d = RX_HUNT;
        end
      end
      // After a framing error the stop bit may still be low: hunting at once
      // would take it for a start bit and give a record with no start edge.
      RX_LINE_WAIT: begin
        if (line_i) begin
          state_d = RX_HUNT;
        end
      end
      // Every 3-bit code is a state; the branch only completes the case.
      default: begin
        state_d = RX_HUNT;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RX_HUNT;
      tcnt_q  <= '0;
    end else begin
      state_q <= state_d;
      tcnt_q  <= tcnt_d;
    end
  end

  // ----------------------------------------------------- data and parity
  // Each bit is written at its own index, so the data is LSB aligned at
  // every point and the bits at and above data_bits stay at the 0 they were
  // cleared to when the frame started.
  //
  // A data, parity or re-qualification sample whose vote the next clock
  // sample decides takes the majority at its tick and that clock sample in
  // the next cycle. Its bit counts towards the break check only then, with
  // its settled value. Stop samples settle in their own decision cycle.
  assign late_sample = samp_late && (bit_sample || par_sample || requal_sample);
  assign late_data   = late_fix_q && !late_start_q && !late_par_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_fix_q   <= 1'b0;
      late_start_q <= 1'b0;
      late_par_q   <= 1'b0;
      late_idx_q   <= '0;
    end else begin
      late_fix_q <= late_sample;
      if (late_sample) begin
        late_start_q <= requal_sample;
        late_par_q   <= par_sample;
        late_idx_q   <= bit_idx_q;
      end
    end
  end

  always_comb begin
    data_late = data_q;
    for (int k = 0; k < DataW; k++) begin
      if (late_idx_q == BitIdxW'(k)) begin
        data_late[k] = sync_i;
      end
    end
  end

  always_comb begin
    bit_idx_d  = bit_idx_q;
    data_d     = data_q;
    ones_odd_d = ones_odd_q;
    any_one_d  = any_one_q;
    par_err_d  = par_err_q;
    if (start_detect) begin
      bit_idx_d  = '0;
      data_d     = '0;
      ones_odd_d = 1'b0;
      any_one_d  = 1'b0;
      par_err_d  = 1'b0;
    end else if (bit_sample) begin
      for (int k = 0; k < DataW; k++) begin
        if (bit_idx_q == BitIdxW'(k)) begin
          data_d[k] = samp_val;
        end
      end
      if (!last_bit) begin
        bit_idx_d = bit_idx_q + BitIdxW'(1);
      end
      ones_odd_d = ones_odd_q ^ samp_val;
      any_one_d  = any_one_q | (samp_val && !samp_late);
    end else if (par_sample) begin
      // Even: data and parity bit hold an even number of ones; odd: odd.
      par_err_d = ones_odd_q ^ samp_val ^ par_odd;
      any_one_d = any_one_q | (samp_val && !samp_late);
    end else if (late_data) begin
      data_d     = data_late;
      ones_odd_d = ones_odd_q ^ (data_q != data_late);
      any_one_d  = any_one_q | sync_i;
    end else if (late_fix_q && late_par_q) begin
      par_err_d = ones_odd_q ^ sync_i ^ par_odd;
      any_one_d = any_one_q | sync_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_idx_q   <= '0;
      data_q      <= '0;
      ones_odd_q  <= 1'b0;
      any_one_q   <= 1'b0;
      par_err_q   <= 1'b0;
      data_done_q <= 1'b0;
    end else begin
      bit_idx_q   <= bit_idx_d;
      data_q      <= data_d;
      ones_odd_q  <= ones_odd_d;
      any_one_q   <= any_one_d;
      par_err_q   <= par_err_d;
      data_done_q <= bit_sample && last_bit && !drop_frame;
    end
  end

  // ------------------------------------------------- stop classification
  // A frame whose start edge came before the time base restarted belongs to
  // no capture: it is still received, so the receiver stays in step with the
  // line, but it gives no strobe, trigger, history entry or record.
  assign drop_frame = frame_stale_q || ts_clear_i;

  // Combinational from flops only (the filtered line, a mux of two flops, or
  // at 8x a mux of the synchronizer and a kept vote), so the matcher's hit
  // and the trigger flop behind it stay a few gates deep.
  assign strobe_o = stop1_sample && !drop_frame;
  assign brk_o = strobe_o && brk_now;
  assign framing_o = strobe_o && !stop_val && any_one_q;
  assign par_err_o = strobe_o && par_err_q && !brk_now;

  // A break or a single stop bit completes the frame at the strobe; with two
  // stop bits the second sample adds its own framing check.
  assign done_o = stop_end && !drop_frame;

  always_comb begin
    if (state_q == RX_STOP2) begin
      rec_par_err = par_err_q;
      rec_framing = stop1_err_q || !stop_val;
      rec_brk     = 1'b0;
      rec_trigger = hit_q;
      rec_capt    = capt_q;
    end else begin
      rec_par_err = par_err_o;
      rec_framing = framing_o;
      rec_brk     = brk_o;
      rec_trigger = hit_i;
      rec_capt    = capture_i;
    end
  end

  assign done_good_o = done_o && !rec_par_err && !rec_framing && !rec_brk;

  // The first stop result, the hit and the capture bit are kept for a frame
  // that completes on its second stop bit. The capture bit is taken only
  // with a strobe, and a restart of the time base clears it: a frame that is
  // dropped is never on its way to the packer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop1_err_q <= 1'b0;
      hit_q       <= 1'b0;
    end else if (stop1_sample) begin
      stop1_err_q <= framing_o;
      hit_q       <= hit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capt_q <= 1'b0;
    end else if (ts_clear_i) begin
      capt_q <= 1'b0;
    end else if (stop1_sample) begin
      capt_q <= strobe_o && capture_i;
    end
  end

  // ------------------------------------------------------------- idle gap
  // Ticks of high line in HUNT, saturating; the line was not idle across a
  // start, false or not.
  assign gap_cond = (cfg_i.idle_gap != '0) && (idle_ticks_q >= idle_thresh);

  always_comb begin
    idle_ticks_d = idle_ticks_q;
    if (start_detect || false_start) begin
      idle_ticks_d = '0;
    end else if ((state_q == RX_HUNT) && tick_i && line_i && (idle_ticks_q != IdleMax)) begin
      idle_ticks_d = idle_ticks_q + IdleW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_ticks_q <= '0;
      gap_q        <= 1'b0;
    end else begin
      idle_ticks_q <= idle_ticks_d;
      if (start_place) begin
        gap_q <= gap_at_start;
      end
    end
  end

  // ------------------------------------------------------ edge timestamp
  // The synchronized line is watched unfiltered so that the timestamp names
  // the start edge to one clock. The edge register takes the first falling
  // edge after a high run the filter would pass (three tick samples and one
  // clock more, before the first or after the third) and then locks: a pulse
  // inside the start bit that the filter rejects, or an edge inside the
  // frame, never moves the timestamp, and a real start edge during a rejected
  // false start is kept. A frame takes its copy when its start is detected.
  assign high_run_passed = sync_i && ((high_ticks_q == HighTicksMax) ||
                                      (tick_i && (high_ticks_q == HighTicksMax - RunW'(1))
                                       && high_early_q));
  // A stop bit that the vote read high and the filter did not pass unlocks
  // the register as a passed high run would, from its completion cycle on.
  assign edge_load = !sync_i && sync_prev_q && (!edge_lock_q || stop_set);

  always_comb begin
    high_ticks_d = high_ticks_q;
    if (!sync_i) begin
      high_ticks_d = '0;
    end else if (tick_i && (high_ticks_q != HighTicksMax)) begin
      high_ticks_d = high_ticks_q + RunW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_prev_q   <= 1'b1;
      high_ticks_q  <= HighTicksMax;
      high_early_q  <= 1'b1;
      edge_lock_q   <= 1'b0;
      edge_ts_q     <= '0;
      start_ts_q    <= '0;
      edge_stale_q  <= 1'b0;
      frame_stale_q <= 1'b0;
    end else begin
      sync_prev_q  <= sync_i;
      high_ticks_q <= high_ticks_d;
      if (tick_i && sync_i && (high_ticks_q == '0)) begin
        high_early_q <= sync_prev_q;
      end
      // A disabled channel has no ticks to judge a high run by, so it keeps
      // the register unlocked: its first start edge once enabled is taken.
      if (!cfg_i.enable) begin
        edge_lock_q <= 1'b0;
      end else if (edge_load) begin
        edge_lock_q <= 1'b1;
      end else if (high_run_passed || stop_set) begin
        edge_lock_q <= 1'b0;
      end
      if (edge_load) begin
        edge_ts_q <= ts_i;
      end
      // A deferred start takes them where it is placed: edges in the
      // cycles that defer it belong to its start bit.
      if (start_place) begin
        start_ts_q <= edge_ts_q;
      end
      // ts_clear_i spans the arm cycle and the synchronizer's latency after
      // it: an edge latched then was sampled on rx_i before the new time base.
      // A locked register keeps its edge, and with it that edge's staleness.
      if (ts_clear_i) begin
        edge_stale_q <= 1'b1;
      end else if (edge_load) begin
        edge_stale_q <= 1'b0;
      end
      if (ts_clear_i) begin
        frame_stale_q <= 1'b1;
      end else if (start_place) begin
        frame_stale_q <= edge_stale_q;
      end
    end
  end

  // --------------------------------------------------------- frame output
  always_comb begin
    frame_d             = frame_q;
    frame_d.ts          = start_ts_q;
    frame_d.data        = data_q;
    frame_d.parity_err  = rec_par_err;
    frame_d.framing_err = rec_framing;
    frame_d.brk         = rec_brk;
    frame_d.trigger     = rec_trigger;
    frame_d.gap         = gap_q;
    frame_d.capt        = rec_capt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
      frame_q       <= '0;
    end else begin
      if (done_o) begin
        frame_valid_q <= 1'b1;
        frame_q       <= frame_d;
      end else if (ts_clear_i || (frame_valid_q && frame_ready_i)) begin
        // A frame completed before the arm but not yet taken is dropped too.
        frame_valid_q <= 1'b0;
      end
    end
  end

  // No frame is in progress in these states, whatever the line does, but
  // for a start straight to DATA, whose start bit is already qualified.
  assign idle_o = ((state_q == RX_HUNT) && !start_firm) || (state_q == RX_BREAK_WAIT) ||
      (state_q == RX_LINE_WAIT);
  // A captured frame is on its way from its strobe until the packer takes it.
  assign inflight_o = ((state_q == RX_STOP2) && capt_q) || (frame_valid_q && frame_q.capt);
  // A clear in the data_done cycle drops the frame as well.
  assign data_done_o = data_done_q && !ts_clear_i;
  // The settled bit shows in its own cycle, which for the last data bit is
  // the data_done cycle in which the matcher takes the data.
  assign data_o = late_data ? data_late : data_q;
  assign frame_valid_o = frame_valid_q;
  assign frame_o = frame_q;
  assign filt_set_o = stop_set;

`ifndef SYNTHESIS
  initial begin
    assert (OVERSAMPLE == 8 || OVERSAMPLE == 16)
    else $fatal(1, "ot_uart_rx: OVERSAMPLE must be 8 or 16");
  end

  logic state_known;
  assign state_known = state_q inside {RX_HUNT, RX_START, RX_DATA, RX_PARITY, RX_STOP1, RX_STOP2,
                                       RX_BREAK_WAIT, RX_LINE_WAIT};
  `OT_ASSERT(a_state_legal, state_known)
  `OT_ASSERT(a_tcnt_hunt, state_q == RX_HUNT && !defer_q |-> tcnt_q == '0)
  `OT_ASSERT(a_tcnt_line_wait, state_q == RX_LINE_WAIT |-> tcnt_q == '0)
  // A completed frame hunts on a high stop sample, on a low filtered line
  // only by setting the filter; a low stop sample waits for the line.
  logic stop_last_sample;
  assign stop_last_sample = (stop1_sample && !brk_now && !cfg_i.two_stop) || stop2_sample;
  `OT_ASSERT(a_hunt_after_high_stop, stop_last_sample && stop_val |=> state_q == RX_HUNT)
  `OT_ASSERT(a_wait_after_low_stop, stop_last_sample && !stop_val |=> state_q == RX_LINE_WAIT)
  `OT_ASSERT(a_set_at_completion, stop_set |-> stop_last_sample && stop_val && !line_i)
  // A frame ending on a low stop sample never leads straight back to HUNT.
  `OT_ASSERT(a_resync_after_framing, done_o && !stop_val && !brk_o |=> state_q == RX_LINE_WAIT)
  `OT_ASSERT(a_tcnt_after_stop_end, stop_end |=> tcnt_q == '0)
  `OT_ASSERT(a_bit_idx_range, bit_idx_q <= NbMax - BitIdxW'(1))
  `OT_ASSERT(a_strobe_in_stop1, strobe_o |-> state_q == RX_STOP1 && stop_due)
  `OT_ASSERT(a_one_event, $onehot0({start_detect, false_start, bit_sample, par_sample,
                                    stop1_sample, stop2_sample}))
  `OT_ASSERT(a_class_with_strobe, par_err_o || framing_o || brk_o |-> strobe_o)
  // A frame that started before the time base restarted is never reported.
  `OT_ASSERT(a_stale_dropped, drop_frame |-> !strobe_o && !done_o && !data_done_o)
  `OT_ASSERT(a_break_alone, brk_o |-> !par_err_o && !framing_o && data_q == '0)
  `OT_ASSERT(a_done_in_stop, done_o |-> state_q == RX_STOP1 || state_q == RX_STOP2)
  `OT_ASSERT(a_done_good_with_done, done_good_o |-> done_o)
  `OT_ASSERT(a_data_done_pulse, data_done_o |=> !data_done_o)
  `OT_ASSERT(a_upper_bits_zero, data_done_o |-> (data_q >> cfg_i.data_bits) == '0)
  `OT_ASSERT(a_disabled_hunt_high,
             state_q == RX_HUNT && !cfg_i.enable && line_i |=> state_q == RX_HUNT)
  `OT_ASSERT(a_disabled_hunt_low,
             state_q == RX_HUNT && !cfg_i.enable && !line_i |=> state_q == RX_LINE_WAIT)
  // A disabled receiver never leaves the idle states.
  `OT_ASSERT(a_disabled_idle, idle_o && !cfg_i.enable |=> idle_o)
  `OT_ASSERT(a_adopt_hunt_stays, state_q == RX_HUNT && adopt_i |=> state_q != RX_START)
  // An adoption at an idle point starts no frame; the channel adopts a
  // change only there.
  `OT_ASSERT(a_adopt_no_start, adopt_i && idle_o |-> !start_detect)
  `OT_ASSERT(a_adopt_stays_idle,
             adopt_i && idle_o |=> state_q inside {RX_HUNT, RX_BREAK_WAIT, RX_LINE_WAIT})
  `OT_ASSERT(a_idle_no_event, idle_o |-> !strobe_o && !done_o && !data_done_q)
  // The capture bit needs a strobe taken while capturing.
  `OT_ASSERT(a_capt_at_strobe,
             done_o && frame_d.capt |-> state_q == RX_STOP2 || (strobe_o && capture_i))
  `OT_ASSERT(a_capt_kept,
             stop1_sample && strobe_o && capture_i && cfg_i.two_stop && !brk_now |=> inflight_o)
  `OT_ASSERT(a_inflight_to_frame, done_o && frame_d.capt |=> inflight_o)
  // In flight until granted or dropped with the time base.
  `OT_ASSERT(
      a_inflight_held,
      inflight_o && !(frame_valid_q && frame_ready_i) && !ts_clear_i && !stop2_sample |=> inflight_o)
  `OT_ASSERT(a_inflight_source, inflight_o |-> state_q == RX_STOP2 || frame_valid_q)
  `OT_ASSERT(a_idle_saturates,
             idle_ticks_q == IdleMax && !start_detect && !false_start |=> idle_ticks_q == IdleMax)
  // The packer drains a frame long before the next one completes.
  `OT_ASSERT(a_frame_not_overwritten, done_o |-> !frame_valid_q || frame_ready_i)
  // A waiting frame is held until taken, unless the time base restarts.
  logic frame_waits;
  assign frame_waits = frame_valid_q && !frame_ready_i && !done_o && !ts_clear_i;
  `OT_ASSERT(a_frame_held, frame_waits |=> frame_valid_q && $stable(frame_q))
  // The edge register loads only while unlocked or at a stop set, and the
  // lock releases only after a high run of three tick samples and one clock
  // more, or at a stop set.
  `OT_ASSERT(a_edge_locked_holds, edge_lock_q && !stop_set |=> $stable(edge_ts_q))
  `OT_ASSERT(a_edge_load_locks, edge_load |=> (edge_lock_q || $past(!cfg_i.enable)
                                ) && edge_ts_q == $past(ts_i))
  `OT_ASSERT(a_edge_lock_release,
             edge_lock_q && !high_run_passed && !stop_set && cfg_i.enable |=> edge_lock_q)
  `OT_ASSERT(a_edge_unlock_stays, !edge_lock_q && !edge_load |=> !edge_lock_q)
  `OT_ASSERT(a_high_ticks_low, !sync_i |=> high_ticks_q == '0)
  `OT_ASSERT(a_high_ticks_hold, !tick_i && sync_i |=> $stable(high_ticks_q))
  // Only a load replaces the edge, so only a load can make it fresh.
  `OT_ASSERT(a_edge_fresh_by_load, edge_stale_q && !edge_load |=> edge_stale_q)
  // The idle flag is raised only at an idle point: no frame in progress.
  `OT_ASSERT(a_idle_at_idle_point, idle_o |-> state_q inside {RX_HUNT, RX_BREAK_WAIT, RX_LINE_WAIT})
  // A sample is settled in the one cycle after a data, parity or
  // re-qualification sample tick; stop samples in their decision cycle.
  logic late_source;
  logic any_event;
  assign late_source = bit_sample || par_sample || requal_sample;
  assign any_event   = late_source || stop_tick || stop1_sample || stop2_sample || start_detect;
  `OT_ASSERT(a_late_one_cycle, late_fix_q |=> !late_fix_q)
  `OT_ASSERT(a_late_after_sample, late_fix_q |-> $past(late_source))
  `OT_ASSERT(a_late_kind, late_fix_q |-> !(late_start_q && late_par_q))
  `OT_ASSERT(a_stop_not_late_fixed, stop_tick || stop_due |=> !late_fix_q)
  `OT_ASSERT(a_late_no_event, late_fix_q |-> !any_event)
  // A false start outside START is the settled re-qualification, and only
  // in the cycle after its tick.
  `OT_ASSERT(a_false_start_late, false_start && time_state != RX_START |-> late_false_start)
  `OT_ASSERT(a_late_false_start, late_false_start |-> $past(requal_sample))
  `OT_ASSERT(a_late_false_start_hunt, late_false_start |=> state_q == RX_HUNT && tcnt_q == '0)
  `OT_ASSERT(a_data_o_settled, !late_data |-> data_o == data_q)
  `OT_ASSERT(a_data_o_late, late_data |=> data_q == $past(data_o))
`endif

endmodule
