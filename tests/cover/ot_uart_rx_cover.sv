// Test-plan cover points of the receiver, observed on its own signals; bound
// into every ot_uart_rx of a coverage build (tests/run.py --coverage).
module ot_uart_rx_cover
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned OVERSAMPLE = 16
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             tick_i,
    input logic                             line_i,
    input logic                             sync_i,
    input ch_cfg_t                          cfg_i,
    input logic    [$clog2(OVERSAMPLE)-1:0] tcnt_q,
    input logic    [                  11:0] idle_ticks_q,
    input logic    [                  11:0] idle_thresh,
    input logic                             start_detect,
    input logic                             start_place,
    input logic                             start_hold,
    input logic                             defer_q,
    input logic                             defer_begin,
    input logic                             defer_run,
    input logic                             start_firm,
    input logic                             idle_o,
    input logic                             false_start,
    input logic                             edge_load,
    input logic                             requal_sample,
    input logic                             bit_sample,
    input logic                             par_sample,
    input logic                             stop_tick,
    input logic                             stop1_sample,
    input logic                             stop2_sample,
    input logic                             stop_set,
    input logic                             drop_frame,
    input logic                             frame_stale_q,
    input logic                             done_o,
    input logic                             strobe_o,
    input logic                             framing_o,
    input logic                             brk_o,
    input frame_t                           frame_d,
    input frame_t                           frame_q,
    input logic                             adopt_i,
    input logic                             capture_i,
    input logic                             hit_q,
    input logic                             capt_q,
    input logic                             frame_valid_q,
    input logic                             frame_ready_i,
    input logic                             inflight_o,
    input logic                             in_hunt,
    input logic                             in_stop1,
    input logic                             in_stop2,
    input logic                             in_start,
    input logic                             in_frame,
    input logic                             in_break_wait,
    input logic                             in_line_wait,
    input logic                             in_data,
    input logic                             sync_prev_q,
    input logic                             edge_lock_q,
    input logic    [                   1:0] high_ticks_q,
    input logic                             high_early_q,
    input logic                             edge_stale_q,
    input logic                             samp_val,
    input logic                             samp_late,
    input logic                             stop_val,
    input logic                             late_data,
    input logic                             late_false_start,
    input logic                             start_data,
    input logic                             long_alt_q,
    input logic                             requal_alt,
    input logic    [             DataW-1:0] data_q,
    input logic    [             DataW-1:0] data_late
);

  localparam int unsigned Half = OVERSAMPLE / 2;
  localparam int unsigned RunW = 2;
  localparam int unsigned CountW = 6;
  // high_ticks in the third tick cycle of a high run, before it counts it.
  localparam logic [RunW-1:0] HighTicksAtThird = RunW'(2);
  // START counts up to HALF-1 from a start at a lead of 0 or more; from
  // OVERSAMPLE + lead, at or above HALF, after a negative 8x lead.
  localparam logic [$clog2(OVERSAMPLE)-1:0] TcntHalf = ($clog2(OVERSAMPLE))'(Half);
  // The largest 8x start estimate: a lead of 3, START from HALF-1.
  localparam logic [$clog2(OVERSAMPLE)-1:0] EstMax = ($clog2(OVERSAMPLE))'(5);
  // The 8x long start to START placed for the edge a clean start follows:
  // the edge's third tick is the one the filter's flip would come on.
  localparam logic [$clog2(OVERSAMPLE)-1:0] BaseClean = ($clog2(OVERSAMPLE))'(2);

  // A start is placed (its timestamp, staleness, gap flag and sample timing
  // taken: start_place) in its HUNT->START cycle, or at 8x in the adoption
  // cycle that defers it; start_detect is the cycle in which the frame
  // starts. The points on a start's edge, estimate and gap read the first.

  // A start edge latched while the receiver was in START, whose START then
  // ended as a false start: the next start takes that edge's timestamp.
  logic              edge_in_start_q;
  logic              false_start_edge_q;
  // Consecutive ticks with the synchronized line high, counted from a sample
  // taken in START: the length of a glitch inside the start bit.
  logic [  RunW-1:0] high_run_q;
  // The receiver left LINE_WAIT and has not started a frame since.
  logic              resync_q;
  // Ticks of low line spent in BREAK_WAIT, saturating at one bit time.
  logic [CountW-1:0] break_low_q;
  // Ticks since a frame completed, while no new frame has started.
  logic              after_done_q;
  logic [CountW-1:0] since_done_q;
  // A falling edge of the synchronized line in HUNT that the edge lock kept
  // out of the edge register, since the last load.
  logic              held_fall_q;
  // The present low run of the synchronized line: it began on a tick's
  // clock, and the tick samples it covers (saturating); the previous cycle
  // was a tick; a low run that covered exactly three tick samples from the
  // first one's clock to the third one's ended in the last cycle, and no tick
  // came since (the longest pulse under two ticks, target 3).
  logic              fall_on_tick_q;
  logic [  RunW-1:0] low_ticks_q;
  logic              tick_prev_q;
  logic              short_pulse_q;
  logic              rise;
  logic              fall;
  logic              short_pulse_end;
  // The edge lock released in the last cycle on the third tick sample of a
  // high run that began on a clock before its first (high_early), a cycle
  // before the count of three would release it; the edge register holds a
  // value loaded in the cycle after such a release.
  logic              early_release_q;
  logic              early_edge_q;
  // The last cycle was a HUNT->START cycle.
  logic              started_q;
  // The edge register loaded in a stop bit (a low pulse at its end, with the
  // next frame right behind).
  logic              edge_in_stop_q;
  // A completion set the filter and no frame has started since; the edge
  // register loaded in that cycle or after it; the frame in progress started
  // after a set on such an edge of its own.
  logic              set_seen_q;
  logic              set_edge_q;
  logic              behind_set_q;
  logic              frame_clean;

  assign rise = sync_i && !sync_prev_q;
  assign frame_clean = !frame_d.parity_err && !frame_d.framing_err && !frame_d.brk;
  assign fall = !sync_i && sync_prev_q;
  assign short_pulse_end = rise && tick_prev_q && fall_on_tick_q && low_ticks_q == 2'd3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_in_start_q    <= 1'b0;
      false_start_edge_q <= 1'b0;
      high_run_q         <= '0;
      resync_q           <= 1'b0;
      break_low_q        <= '0;
      after_done_q       <= 1'b0;
      since_done_q       <= '0;
      held_fall_q        <= 1'b0;
      early_release_q    <= 1'b0;
      early_edge_q       <= 1'b0;
      started_q          <= 1'b0;
      edge_in_stop_q     <= 1'b0;
      set_seen_q         <= 1'b0;
      set_edge_q         <= 1'b0;
      behind_set_q       <= 1'b0;
      fall_on_tick_q     <= 1'b0;
      low_ticks_q        <= '0;
      tick_prev_q        <= 1'b0;
      short_pulse_q      <= 1'b0;
    end else begin
      if (edge_load || start_place) begin
        held_fall_q <= 1'b0;
      end else if (fall && edge_lock_q && in_hunt) begin
        held_fall_q <= 1'b1;
      end
      early_release_q <= edge_lock_q && tick_i && sync_i && high_ticks_q == HighTicksAtThird
          && high_early_q;
      if (edge_load) begin
        early_edge_q <= early_release_q;
      end
      tick_prev_q <= tick_i;
      started_q   <= start_detect;
      if (edge_load) begin
        edge_in_stop_q <= in_stop1 || in_stop2;
      end
      if (stop_set) begin
        set_seen_q <= 1'b1;
      end else if (start_detect) begin
        set_seen_q <= 1'b0;
      end
      if (edge_load) begin
        set_edge_q <= stop_set || set_seen_q;
      end else if (stop_set) begin
        set_edge_q <= 1'b0;
      end
      if (start_detect) begin
        behind_set_q <= set_seen_q && set_edge_q;
      end
      if (fall) begin
        fall_on_tick_q <= tick_i;
        low_ticks_q    <= RunW'(tick_i);
      end else if (!sync_i && tick_i && low_ticks_q != '1) begin
        low_ticks_q <= low_ticks_q + 1'b1;
      end
      if (short_pulse_end) begin
        short_pulse_q <= 1'b1;
      end else if (tick_i) begin
        short_pulse_q <= 1'b0;
      end
      if (edge_load) begin
        edge_in_start_q <= in_start;
      end
      if (start_place) begin
        false_start_edge_q <= 1'b0;
      end else if (false_start) begin
        false_start_edge_q <= edge_in_start_q || edge_load;
      end else if (edge_load && !in_start) begin
        false_start_edge_q <= 1'b0;
      end
      if (tick_i) begin
        if (!sync_i) begin
          high_run_q <= '0;
        end else if ((in_start || high_run_q != '0) && high_run_q != '1) begin
          high_run_q <= high_run_q + 1'b1;
        end
      end
      if (start_detect) begin
        resync_q <= 1'b0;
      end else if (in_line_wait && line_i) begin
        resync_q <= 1'b1;
      end
      if (!in_break_wait) begin
        break_low_q <= '0;
      end else if (tick_i && !line_i && break_low_q < CountW'(OVERSAMPLE)) begin
        break_low_q <= break_low_q + 1'b1;
      end
      if (done_o) begin
        after_done_q <= 1'b1;
        since_done_q <= '0;
      end else if (start_detect || in_line_wait || in_break_wait) begin
        after_done_q <= 1'b0;
      end else if (tick_i && since_done_q != '1) begin
        since_done_q <= since_done_q + 1'b1;
      end
    end
  end

  // Every format: 5..9 data bits, no, even or odd parity, one or two stop bits.
  covergroup cg_rx_format @(posedge clk_i iff (rst_ni && done_o));
    c_bits: coverpoint cfg_i.data_bits {
      bins b5 = {5}; bins b6 = {6}; bins b7 = {7}; bins b8 = {8}; bins b9 = {9};
    }
    c_parity: coverpoint cfg_i.parity {
      bins none = {PAR_NONE}; bins even = {PAR_EVEN}; bins odd = {PAR_ODD};
    }
    c_stop: coverpoint cfg_i.two_stop {bins one = {1'b0}; bins two = {1'b1};}
    cp_rx_all_formats: cross c_bits, c_parity, c_stop;
  endgroup
  cg_rx_format u_cg_rx_format = new;

  cp_rx_false_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) false_start);
  cp_rx_false_start_edge :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && false_start_edge_q);
  // The pulse ends on a low sample after exactly two (under the filter's
  // limit) or three (over it) high samples.
  cp_rx_glitch_start_under :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && !sync_i && high_run_q == 2'd2);
  cp_rx_glitch_start_over :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tick_i && !sync_i && high_run_q == 2'd3);
  // A frame starts with a later falling edge held off by the edge lock: its
  // timestamp is the earlier edge. With that edge stale, the frame is
  // dropped although the held edge came after the time base restarted.
  cp_rx_start_edge_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && held_fall_q);
  cp_rx_start_edge_stale :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && held_fall_q
                  && edge_stale_q);
  // A frame starts on the falling edge of the clock after the third tick
  // sample of a high run that began before its first: the lock released on
  // that tick through high_early.
  cp_rx_start_edge_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && early_edge_q);
  // The longest low pulse under two ticks on an idle line ends with the
  // receiver still in HUNT, and in a high data bit right before its sample
  // tick, which still reads 1.
  if (1) begin : g_t3_idle
    cp_rx_t3_pulse :
    cover property (@(posedge clk_i) disable iff (!rst_ni) short_pulse_end && in_hunt && line_i
                    && cfg_i.enable);
  end
  if (1) begin : g_t3_bit
    cp_rx_t3_pulse :
    cover property (@(posedge clk_i) disable iff (!rst_ni) short_pulse_q && in_data && tick_i
                    && tcnt_q == '1 && samp_val);
  end
  cp_rx_parity_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && frame_d.parity_err);
  if (1) begin : g_first_stop
    cp_rx_framing_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni) framing_o);
  end
  if (1) begin : g_second_stop
    cp_rx_framing_err :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stop2_sample && !drop_frame && !line_i);
  end
  cp_rx_framing_resync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_detect && resync_q);
  if (1) begin : g_break
    cp_rx_break :
    cover property (@(posedge clk_i) disable iff (!rst_ni) brk_o);
  end
  // A break that stayed low a full bit time past its stop sample ends here.
  if (1) begin : g_long_break
    cp_rx_break :
    cover property (@(posedge clk_i) disable iff (!rst_ni) in_break_wait && tick_i && line_i
                    && tcnt_q == '1 && break_low_q == CountW'(OVERSAMPLE));
  end
  if (1) begin : g_gap_set
    cp_rx_gap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && cfg_i.idle_gap != '0
                    && idle_ticks_q >= idle_thresh);
  end
  if (1) begin : g_gap_clear
    cp_rx_gap :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && cfg_i.idle_gap != '0
                    && idle_ticks_q < idle_thresh);
  end
  // With one stop bit, the next start is seen at most HALF + 1 ticks after
  // the stop strobe (three of them the filter's delay): its edge came before
  // the nominal end of the stop bit, from a fast sender.
  cp_rx_b2b_plus2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_detect && after_done_q
                  && !cfg_i.two_stop && since_done_q <= CountW'(Half + 1));
  // A frame that started before the time base restarted reaches its stop
  // sample and is dropped.
  cp_arm_across_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stop1_sample && frame_stale_q);
  // Adoption of changed settings at each idle point.
  cp_cfg_adopt_break_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_i && in_break_wait);
  cp_cfg_adopt_line_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_i && in_line_wait && !line_i);
  // A changing adoption in the cycle a start would be detected holds it.
  if (1) begin : g_changing
    cp_cfg_adopt_start_cycle :
    cover property (@(posedge clk_i) disable iff (!rst_ni) adopt_i && in_hunt && cfg_i.enable
                    && !line_i);
  end
  // The capture bit taken at the strobe reaches the frame with one stop bit,
  // and with two it is kept through the second.
  if (1) begin : g_one_stop
    cp_rx_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && in_stop1 && frame_d.capt);
  end
  if (1) begin : g_two_stop
    cp_rx_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && in_stop2 && frame_d.capt);
  end
  // In flight through the second stop bit, and up to the grant.
  if (1) begin : g_stop2
    cp_rx_inflight :
    cover property (@(posedge clk_i) disable iff (!rst_ni) inflight_o && in_stop2 && capt_q);
  end
  if (1) begin : g_grant
    cp_rx_inflight :
    cover property (@(posedge clk_i) disable iff (!rst_ni) inflight_o && frame_valid_q
                    && frame_q.capt && frame_ready_i);
  end
  // The frame that fired the trigger completes its second stop bit after
  // the capture ended.
  cp_capt_disarm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && in_stop2 && hit_q && capt_q
                  && !capture_i);
  // At 8x a data sample whose vote ends in a bare run on its own tick is
  // settled by the next clock sample: the bit changes, or keeps its value.
  if (1) begin : g_late_changed
    cp_rx_late_fix_data :
    cover property (@(posedge clk_i) disable iff (!rst_ni) late_data && data_late != data_q);
  end
  if (1) begin : g_late_kept
    cp_rx_late_fix_data :
    cover property (@(posedge clk_i) disable iff (!rst_ni) late_data && data_late == data_q);
  end
  // At 8x a stop sample whose vote ends in a bare run on its own tick is
  // settled by the next clock sample in its decision cycle: it differs from
  // the vote kept at the tick (a pulse under two ticks outvoted nothing), or
  // keeps it. The kept vote lives in the receiver's 8x vote block.
  if (OVERSAMPLE == 8) begin : g_late_stop_changed
    cp_rx_late_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) g_vote.stop_due_q && g_vote.stop_late_q
                    && stop_val != g_vote.stop_vote_q);
  end
  if (OVERSAMPLE == 8) begin : g_late_stop_kept
    cp_rx_late_stop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) g_vote.stop_due_q && g_vote.stop_late_q
                    && stop_val == g_vote.stop_vote_q);
  end
  // A re-qualification left to the next clock sample, which is high: a false
  // start one cycle after the tick.
  cp_rx_late_false_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_false_start);
  // At 8x a frame started with its start estimate at 0 or 1 tick (the
  // filter's count short of saturation at the edge): a negative lead, tcnt
  // loaded at OVERSAMPLE + lead. Its edge taken outside a stop bit (the
  // first start edge after an enable), and in one (a frame right behind a
  // low pulse at the end of a stop bit).
  if (1) begin : g_negative_lead_edge
    cp_rx_negative_lead :
    cover property (@(posedge clk_i) disable iff (!rst_ni) started_q && in_start
                    && tcnt_q >= TcntHalf && !edge_in_stop_q);
  end
  if (1) begin : g_negative_lead_stop_pulse
    cp_rx_negative_lead :
    cover property (@(posedge clk_i) disable iff (!rst_ni) started_q && in_start
                    && tcnt_q >= TcntHalf && edge_in_stop_q);
  end
  // At 8x a start whose samples follow the next edge (base below age): with
  // the start edge before the last stop sample tick S (a low pulse in the
  // stop bit), and with it on S or the tick after it; and a start with est
  // 5 (lead 3, a high pulse that delays the flip five ticks). The estimate
  // lives in the receiver's 8x vote block.
  if (OVERSAMPLE == 8) begin : g_next_edge_before_stop
    cp_rx_next_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place
                    && g_vote.edge_in_frame_q && g_vote.base_age < g_vote.age_q);
  end
  if (OVERSAMPLE == 8) begin : g_next_edge_at_stop
    cp_rx_next_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place
                    && g_vote.edge_at_stop_q && g_vote.base_age < g_vote.age_q);
  end
  if (OVERSAMPLE == 8) begin : g_next_edge_est_max
    cp_rx_next_edge :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && g_vote.est_age == EstMax);
  end
  // At 8x a completion that reads its last stop sample high on a low
  // filtered line sets the filter and clears a held edge lock; a falling
  // edge in that very cycle loads the edge register; the frame behind
  // starts on an edge of its own taken after the set and completes with no
  // flag.
  if (OVERSAMPLE == 8) begin : g_stop_set_unlock
    cp_rx_stop_set :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stop_set && edge_lock_q && !edge_load);
  end
  if (OVERSAMPLE == 8) begin : g_stop_set_edge
    cp_rx_stop_set :
    cover property (@(posedge clk_i) disable iff (!rst_ni) stop_set && edge_load);
  end
  if (OVERSAMPLE == 8) begin : g_stop_set_behind
    cp_rx_stop_set :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && behind_set_q && frame_clean);
  end
  // At 8x a sample whose run of three votes, not the newest, has the other
  // level on the clock before its first vote and its own on the clock after
  // its last: the run is kept. The votes live in the receiver's 8x vote
  // block.
  if (OVERSAMPLE == 8) begin : g_vote_after
    logic [1:0] kept;
    always_comb begin
      for (int j = 0; j < 2; j++) begin
        kept[j] = g_vote.vote_bare && (g_vote.votes[j] == g_vote.vote_major)
            && (g_vote.votes[j+1] == g_vote.vote_major) && (g_vote.votes[j+2] == g_vote.vote_major)
            && (g_vote.votes_prev[j] != g_vote.vote_major)
            && (g_vote.votes_next[j] == g_vote.vote_major);
      end
    end
    cp_rx_vote_after :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (requal_sample || bit_sample
                    || par_sample || stop_tick) && tick_i && (|kept)
                    && samp_val == g_vote.vote_major);
  end
  // At 8x a start whose edge's first tick samples high (a high pulse over
  // it): the age counts from that tick. Also such a frame completing with
  // no flag.
  if (OVERSAMPLE == 8) begin : g_edge_tick
    logic first_high_q;  // the counted edge's first tick sampled high
    logic started_high_q;  // the frame in progress started on such an edge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_high_q   <= 1'b0;
        started_high_q <= 1'b0;
      end else begin
        if (tick_i && g_vote.raw_edge) begin
          first_high_q <= sync_i;
        end
        if (start_place) begin
          started_high_q <= first_high_q;
        end
      end
    end
    if (1) begin : g_start
      cp_rx_edge_tick_high :
      cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && first_high_q
                      && g_vote.age_q != '1);
    end
    if (1) begin : g_done
      cp_rx_edge_tick_high :
      cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && started_high_q
                      && frame_clean);
    end
  end
  // At 8x a start on a still-high filtered line after a long low run (spec
  // 4.3, "Long start"): to START for a seven-sample start bit with a high
  // pulse on its third to fifth tick samples, behind a long first low run
  // (lbase 2); straight to DATA, placed for an edge whose re-qualification
  // tick has passed (lbase 6 or 7); and armed, with the edge it follows
  // within the bit count, but refused, that tick's sample high. The arm,
  // the ages it reads whole and its refusal live in the receiver's 8x vote
  // block.
  if (OVERSAMPLE == 8) begin : g_long_start_to_start
    cp_rx_long_start :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && line_i && !start_data
                    && g_vote.long_base == BaseClean);
  end
  if (OVERSAMPLE == 8) begin : g_long_start_to_data
    cp_rx_long_start :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_place && start_data);
  end
  if (OVERSAMPLE == 8) begin : g_long_start_refused
    cp_rx_long_start :
    cover property (@(posedge clk_i) disable iff (!rst_ni) g_vote.long_start_q
                    && g_vote.long_exact && g_vote.long_refused && in_hunt && cfg_i.enable
                    && line_i);
  end
  // At 8x a long start that keeps its start edge in reserve (spec 4.3,
  // "Which edge Y is"): its re-qualification on the next edge passes (a
  // start bit on that edge, after a stop-bit pulse five ticks before it),
  // and one reads 1 and turns to the start edge, to DATA (a start bit on
  // the start edge, whose run after the pulse is long).
  if (OVERSAMPLE == 8) begin : g_long_alt_next
    cp_rx_long_alt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) long_alt_q && requal_sample
                    && !samp_val && !samp_late);
  end
  if (OVERSAMPLE == 8) begin : g_long_alt_turn
    cp_rx_long_alt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) requal_alt);
  end
  // At 8x a long start to START held by an adoption cycle: the cycle that
  // defers it places it, on a high filtered line (a long start to DATA is
  // no idle point, and nothing defers it).
  if (OVERSAMPLE == 8) begin : g_long_adopt
    cp_rx_long_adopt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) defer_begin && line_i);
  end
  // At 8x a deferred start's count runs on by START's rules (spec 4.3,
  // HUNT, "Deferred start"): a tick counted in a later adoption cycle, which
  // holds the start again; a tick counted in the cycle that starts it, to
  // START; and its re-qualification tick taken in HUNT, passed (a low
  // sample that needs no next clock sample: the frame goes straight to
  // DATA) and failed (a false start, nothing starts).
  if (OVERSAMPLE == 8) begin : g_defer_tick_adopt
    cp_rx_defer_tick :
    cover property (@(posedge clk_i) disable iff (!rst_ni) defer_run && start_hold && tick_i);
  end
  if (OVERSAMPLE == 8) begin : g_defer_tick_start
    cp_rx_defer_tick :
    cover property (@(posedge clk_i) disable iff (!rst_ni) defer_run && start_detect && tick_i
                    && !requal_sample);
  end
  if (OVERSAMPLE == 8) begin : g_defer_requal_passed
    cp_rx_defer_tick :
    cover property (@(posedge clk_i) disable iff (!rst_ni) defer_run && requal_sample
                    && start_detect && !samp_val && !samp_late);
  end
  if (OVERSAMPLE == 8) begin : g_defer_requal_failed
    cp_rx_defer_tick :
    cover property (@(posedge clk_i) disable iff (!rst_ni) defer_run && requal_sample
                    && false_start);
  end
  // At 8x a HUNT cycle whose start goes straight to DATA, its start bit
  // already qualified, is no idle point: a long start past its
  // re-qualification tick, and a deferred start whose re-qualification comes
  // in HUNT; idle_o is 0 in it.
  if (OVERSAMPLE == 8) begin : g_start_firm_long
    cp_rx_start_firm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_firm && !defer_q && start_detect
                    && in_hunt && !idle_o);
  end
  if (OVERSAMPLE == 8) begin : g_start_firm_defer
    cp_rx_start_firm :
    cover property (@(posedge clk_i) disable iff (!rst_ni) start_firm && defer_q && start_detect
                    && in_hunt && !idle_o);
  end
  if (1) begin : g_in_frame
    cp_reset_in_operation :
    cover property (@(negedge rst_ni) $time > 0 && in_frame);
  end

endmodule

bind ot_uart_rx ot_uart_rx_cover #(
    .OVERSAMPLE(OVERSAMPLE)
) u_cover (
    .*,
    .in_start     (state_q == RX_START),
    .in_frame     (!(state_q inside {RX_HUNT, RX_BREAK_WAIT, RX_LINE_WAIT})),
    .in_break_wait(state_q == RX_BREAK_WAIT),
    .in_line_wait (state_q == RX_LINE_WAIT),
    .in_hunt      (state_q == RX_HUNT),
    .in_data      (state_q == RX_DATA),
    .in_stop1     (state_q == RX_STOP1),
    .in_stop2     (state_q == RX_STOP2)
);
