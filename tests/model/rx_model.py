"""Cycle-exact reference model of the tick generator, glitch filter, low-run
measure and receiver, alone and chained as in one ot_channel (spec sections
2.3, 3, 4), written from the specification, frames across an arm (ts_clear,
spec 4.4), the frame register (spec 4.5), the capture bit and the in-flight
flag (spec 7.3) included. It steps on ticks, line events and clears, never
per clock (the low-run measure and tick_gen_trace aside). Cycle
k is the period that begins with the k-th rising edge after reset release.
ACC_W is a parameter of the channel model (16..32).
"""
import copy
from bisect import bisect_right
from collections import Counter
from dataclasses import dataclass, field

from model.ot_types import ACC_W, PAR_NONE, PAR_ODD, TS_SYNC_LATENCY, TS_W
from model.trig_model import clamp_ch_cfg

HUNT, START, DATA, PARITY, STOP1, STOP2, BREAK_WAIT, LINE_WAIT = range(8)
STATE_NAMES = ("HUNT", "START", "DATA", "PARITY", "STOP1", "STOP2", "BREAK_WAIT",
               "LINE_WAIT")
# The edge register loads on a falling edge of the synchronized line while
# edge_lock is clear, in every receiver state (spec 4.4); the frame copies it
# on HUNT->START.
EDGE_LOAD_STATES = tuple(range(8))
# high_ticks saturates here: a high run over three tick samples, which with
# one clock sample more (after the third, or before the first: high_early)
# releases edge_lock (spec 4.4).
HIGH_TICKS_MAX = 3
# ts_clear_i is high in the arm cycle and the TsSyncLatency cycles after it.
TS_CLEAR_CYCLES = TS_SYNC_LATENCY + 1
IDLE_TICKS_MAX = 4095
# The 8x start estimate (spec 4.3). ``age`` counts ticks from the first tick
# at or after the start edge the edge register takes, whatever it samples,
# ``next_age`` from that of the next edge (the first falling edge after it on
# a high filtered line while the register is locked; without one it equals
# ``age``); both saturate at 15, and the estimate reads them capped at 7
# (AGE_MAX); the long start reads ``next_age`` alone, as it is (lbase).
# Where the start edge lies against the previous frame's stop reference tick
# S picks the edge the samples follow (base) and the one they stay at most
# LATE_MAX ticks after (bound): est = min(base, max(4, bound - 2)), at most
# 5, lead = est - 2. S is the tick of the last stop bit on which tcnt ==
# OVERSAMPLE - 1 - shift, with shift = bound - est of that frame (at most
# SHIFT_MAX): its last stop sample tick as it would lie for the frame placed
# at its bound edge. A low pulse before the edge,
# or the first start edge after an enable, can leave the filter's count short
# of saturation and the estimate at 0 or 1. A negative lead starts tcnt at
# OVERSAMPLE + lead, and START counts through OVERSAMPLE-1 to 0 on its way to
# HALF-1; a lead of 3 starts it at HALF-1.
AGE_MAX, FLIP_AGE_MAX, LATE_MAX, FILTER_DELAY = 7, 4, 2, 2
# The 4-bit ages' saturation (spec 4.3, ``age`` and ``next_age``).
AGE_SAT = 15
SHIFT_MAX = LATE_MAX
# The rules for S of _RxEngine (stop_ref): spec 4.3's, and two for the
# self-check's comparisons only.
STOP_REF_RULES = {True: "bound", "bound": "bound", "base": "base", False: None, None: None}
EST_MAX = AGE_MAX - LATE_MAX
# The 8x long start (spec 4.3): one placed for an edge this many ticks back
# or more has passed its re-qualification tick (Y + 6) and goes to DATA; one
# whose edge lies more than LONG_BASE_MAX ticks back (lbase = next_age, as
# it is) does not come. A long start to START with lbase FILTER_DELAY and
# ``age`` LONG_ALT_AGE is placed for the next edge B and keeps the start
# edge A, five ticks before it, in reserve (long_alt): a re-qualification
# that reads 1 at its tick (B + 6, which is A + 11) goes on to DATA with
# tcnt LONG_ALT_TCNT, placed for A, instead of a false start.
REQUAL_AGE = 8 // 2 + FILTER_DELAY
LONG_BASE_MAX = AGE_MAX
LONG_ALT_AGE = AGE_MAX
LONG_ALT_TCNT = LONG_ALT_AGE - FILTER_DELAY
LEAD_MIN, LEAD_MAX = -FILTER_DELAY, EST_MAX - FILTER_DELAY
FILTER_MAX = 3
NEVER = float("inf")


# Idle points (spec 2.3): no frame is in progress in these receiver states.
IDLE_STATES = (HUNT, BREAK_WAIT, LINE_WAIT)
ACC_W_MIN, ACC_W_MAX = 16, 32


def normalize(transitions, initial=1):
    """Sorted (cycle, level) list with one entry per cycle (the last one wins)
    and no entry that repeats the level before it."""
    by_cycle = {}
    for cycle, level in sorted(transitions, key=lambda item: item[0]):
        by_cycle[cycle] = int(level)
    out = []
    level_now = initial
    for cycle in sorted(by_cycle):
        if by_cycle[cycle] != level_now:
            level_now = by_cycle[cycle]
            out.append((cycle, level_now))
    return out


def ts_clear_window(arm_cycles):
    """Sorted cycles with ts_clear_i high for arms taking effect in
    ``arm_cycles`` (arm_start): each arm cycle and the TsSyncLatency = 2
    cycles after it (spec 4.4, the controller's ts_clear_o)."""
    return sorted({cycle + k for cycle in arm_cycles for k in range(TS_CLEAR_CYCLES)})


class FrameRegister:
    """The receiver's one-entry frame register (spec 4.5) with the discard of
    spec 4.4: a completed frame is offered on frame_valid from the cycle after
    its completion until a cycle with frame_ready (taken); in a ts_clear cycle
    without frame_ready it is discarded (frame_valid low from the next cycle).
    With frame_ready in a ts_clear cycle the handshake happens as usual: the
    packer takes the frame, and the buffer stores nothing of it because
    ``store`` is low in the push cycle (which is in or right after the
    window: the push comes a cycle after the grant).

    Use: ``step(cycle, ready, done_frame)`` once per cycle in order; returns
    (frame_valid, frame shown) for that cycle, before ``done_frame`` (a frame
    completing in that cycle) is loaded at its end."""

    def __init__(self, ts_clear_cycles=()):
        self.clear = set(ts_clear_cycles)
        self.frame = None
        self.taken = []           # (cycle, frame)
        self.discarded = []       # (cycle, frame): the ts_clear cycle that dropped it

    def step(self, cycle, ready, done_frame=None):
        shown = self.frame
        valid = int(shown is not None)
        if done_frame is not None:
            assert not valid or ready, "a completing frame found frame_valid still high"
            if valid:
                self.taken.append((cycle, shown))
            self.frame = done_frame
        elif valid and ready:
            self.taken.append((cycle, shown))
            self.frame = None
        elif valid and cycle in self.clear:
            self.discarded.append((cycle, shown))
            self.frame = None
        return valid, shown


class Levels:
    """A line given as transitions: level(c) is the last level set at or before c."""

    def __init__(self, transitions, initial=1):
        self.transitions = normalize(transitions, initial)
        self.cycles = [cycle for cycle, _ in self.transitions]
        self.initial = initial

    def at(self, cycle):
        index = bisect_right(self.cycles, cycle)
        return self.transitions[index - 1][1] if index else self.initial

    def next_change_after(self, cycle):
        index = bisect_right(self.cycles, cycle)
        return self.cycles[index] if index < len(self.cycles) else NEVER

    def falls(self):
        """Cycles in which the line is 0 and was 1 in the cycle before."""
        return [cycle for cycle, level in self.transitions if level == 0]


class PhaseAccumulator:
    """acc(c) = acc(c-1) + inc(c-1) mod 2^W; tick(c) is that addition's carry.

    Holds a reference: acc(ref) and the increment used from cycle ref on."""

    def __init__(self, acc_w=ACC_W, inc_at_reset=0):
        self.modulus = 1 << acc_w
        self.ref = -1          # before edge 0 the flop holds its reset value 0
        self.acc_ref = 0
        self.inc = inc_at_reset

    def acc_at(self, cycle):
        return (self.acc_ref + (cycle - self.ref) * self.inc) % self.modulus

    def next_tick_after(self, cycle):
        if self.inc == 0:
            return NEVER
        gap = self.modulus - self.acc_at(cycle)
        return cycle + -(-gap // self.inc)

    def set_inc(self, cycle, inc):
        """baud_inc holds ``inc`` from ``cycle`` on (first used at edge cycle+1)."""
        self.acc_ref = self.acc_at(cycle)
        self.ref = cycle
        self.inc = inc


def tick_cycles(inc_schedule, end_cycle, acc_w=ACC_W):
    """Tick cycles below ``end_cycle`` of ot_tick_gen.

    inc_schedule: [(cycle, baud_inc)], baud_inc_i from that cycle on; an entry
    at cycle -1 (the cycle before edge 0) sets the value seen by edge 0."""
    schedule = sorted(inc_schedule)
    inc_reset = 0
    if schedule and schedule[0][0] <= -1:
        inc_reset = schedule.pop(0)[1]
    acc = PhaseAccumulator(acc_w, inc_reset)
    ticks = []
    decided = -1
    for change_cycle, inc in schedule + [(end_cycle, None)]:
        limit = min(change_cycle, end_cycle - 1)
        tick = acc.next_tick_after(decided)
        while tick <= limit:
            ticks.append(tick)
            tick = acc.next_tick_after(tick)
        if inc is None or change_cycle >= end_cycle:
            break
        acc.set_inc(change_cycle, inc)
        decided = change_cycle
    return ticks


def tick_gen_trace(inc_schedule, end_cycle, acc_w=ACC_W):
    """ot_tick_gen clock by clock: (tick cycles, phase per cycle) below
    ``end_cycle``, phase[c] the flop ``acc`` in cycle c (``phase_o``, spec 3).
    inc_schedule as for tick_cycles (an entry at cycle -1 sets the value seen
    by edge 0); the ticks are tick_cycles'."""
    modulus = 1 << acc_w
    changes = dict(sorted(inc_schedule))
    inc = changes.pop(-1, 0) if changes and min(changes) <= -1 else 0
    changes = {c: v for c, v in changes.items() if c >= 0}
    acc, ticks, phase = 0, [], []
    for cycle in range(end_cycle):
        # the flop in this cycle: last cycle's value plus last cycle's increment
        total = acc + (inc % modulus)
        acc = total % modulus
        if total >> acc_w:
            ticks.append(cycle)
        phase.append(acc)
        inc = changes.get(cycle, inc)
    return ticks, phase


# The low-run measure (spec 4.6, ot_low_run): run_ticks saturates here, where
# a run is long whatever the phase; with LOW_RUN_PHASE_TICKS ticks it is long
# once the phase is back where the run began.
LOW_RUN_TICKS_MAX, LOW_RUN_PHASE_TICKS = 3, 2


class LowRun:
    """ot_low_run's flops (spec 4.6): ``prev`` (sync one cycle earlier),
    ``run_acc`` (the phase in the run's first cycle) and ``run_ticks`` (the
    ticks after that cycle, before the present one, saturating at 3). In a
    cycle n with sync 0 after a cycle with sync 0, K = min(run_ticks + tick,
    3) counts the ticks in n0 + 1 .. n, and (n - n0) * baud_inc = K * 2^ACC_W
    + acc(n) - acc(n0) (spec 3), so the run has lasted two tick periods
    exactly when K is 3, or K is 2 and the phase is back at or past run_acc.

    Use: ``step(sync, tick, phase)`` once per cycle in order (or only in the
    cycles in which sync falls, a tick comes or long is wanted, with
    ``prev``, the sync of the cycle before, given: the flops change only
    there); returns long_o of that cycle, before the cycle's update."""

    def __init__(self):
        self.prev, self.run_acc, self.run_ticks = 1, 0, 0

    def long(self, sync, tick, phase):
        """long_o in a cycle with inputs sync, tick and phase (combinational)."""
        if sync or self.prev:
            return 0
        count = min(self.run_ticks + tick, LOW_RUN_TICKS_MAX)
        return int(count == LOW_RUN_TICKS_MAX
                   or (count == LOW_RUN_PHASE_TICKS and phase >= self.run_acc))

    def step(self, sync, tick, phase, prev=None):
        if prev is not None:
            self.prev = prev
        out = self.long(sync, tick, phase)
        if not sync and self.prev:
            self.run_acc, self.run_ticks = phase, 0
        elif not sync:
            self.run_ticks = min(self.run_ticks + tick, LOW_RUN_TICKS_MAX)
        self.prev = sync
        return out


def low_run_cycles(sync, ticks, phase):
    """The cycles with long_o 1 (spec 4.6) for one run of ot_low_run: ``sync``
    the synchronized line per cycle from cycle 0, ``ticks`` the tick cycles,
    ``phase`` the tick generator's accumulator per cycle (a sequence, or a
    function of the cycle)."""
    tick_set = set(ticks)
    phase_at = phase if callable(phase) else phase.__getitem__
    measure = LowRun()
    return [cycle for cycle, level in enumerate(sync)
            if measure.step(level, int(cycle in tick_set), phase_at(cycle))]


def low_run_transitions(sync_transitions, ticks, phase, end_cycle):
    """long_o as (cycle, level) transitions (normalize), for UartRxModel's
    low_long_i: sync given as transitions (sync 1 before the first), ticks
    and phase as for low_run_cycles, cycles below ``end_cycle``."""
    levels = Levels(sync_transitions)
    cycles = low_run_cycles([levels.at(c) for c in range(end_cycle)], ticks, phase)
    out = []
    for cycle in cycles:
        if not out or out[-1][0] != cycle:
            out += [(cycle, 1), (cycle + 1, 0)]
        else:
            out[-1] = (cycle + 1, 0)
    return normalize(out, 0)


class GlitchFilter:
    """ot_glitch_filter's flops (spec 4.2): the count, the settled level
    ``line_q``, ``prev`` (the input one cycle earlier), ``pre`` (``prev`` at
    the last two ticks, ``pre[0]`` the newer) and ``flip_wait``."""

    def __init__(self):
        self.count, self.line_q, self.prev = FILTER_MAX, 1, 1
        self.pre = [1, 1]
        self.flip_wait = 0

    def output(self, sync):
        """line in a cycle whose input is ``sync``, before that cycle's update."""
        return sync if self.flip_wait else self.line_q

    def step(self, sync, tick, prev=None, set_high=False):
        """One cycle: ``sync`` the input in it, ``tick`` the tick in it,
        ``prev`` the input one cycle earlier (None: the one given to the last
        step, for a caller that steps every cycle), ``set_high`` the
        receiver's set (spec 4.2, "Set"): the decided state is the count
        saturated high, ``line_q`` 1 and no waiting flip, in place of the
        waiting flip's decision, and this cycle's tick steps from there."""
        if prev is None:
            prev = self.prev
        if set_high:
            self.count, self.line_q, self.flip_wait = FILTER_MAX, 1, 0
        elif self.flip_wait:
            # the flip of the last tick waits for this clock sample
            if sync != self.line_q:
                self.line_q = sync
                self.count = FILTER_MAX if sync else 0
            self.flip_wait = 0
        if tick:
            target = 1 - self.line_q
            count = min(self.count + 1, FILTER_MAX) if sync else max(self.count - 1, 0)
            flip = count == (FILTER_MAX if target else 0)
            if flip and self.pre[1] == target:
                self.line_q, self.count = target, count
            elif flip:
                self.count = FILTER_MAX - 1 if target else 1
                self.flip_wait = 1
            else:
                self.count = count
            self.pre = [prev, self.pre[0]]
        self.prev = sync


def start_estimate(age, next_age, edge_in_frame, edge_at_stop, stop_gap):
    """The 8x estimate ``est`` of spec 4.3, read in the cycle that places the
    start (its HUNT->START cycle, or the adoption cycle that defers it), the
    ages capped at AGE_MAX:
    the samples follow the next edge when the start edge came before S with
    the line high on S or the tick after it, the next edge but at most
    LATE_MAX ticks after the start edge when it came before S otherwise or
    on S or the tick after it, else the start edge; moved towards the flip
    from an edge more than FLIP_AGE_MAX ticks before it, but no more than
    LATE_MAX ticks past the bound."""
    return start_placement(age, next_age, edge_in_frame, edge_at_stop, stop_gap)[2]


def start_placement(age, next_age, edge_in_frame, edge_at_stop, stop_gap, cap=AGE_MAX):
    """(base, bound, est) of spec 4.3 (start_estimate), as ages: ``bound -
    est`` is the frame's ``shift``, the ticks by which its samples lie
    after its bound edge Z (towards the flip, or towards the next edge
    where base follows it), at most SHIFT_MAX. The ages are read capped at
    ``cap`` (spec 4.3: at 7 for the estimate); ``cap`` None reads them as
    they are. The long start reads neither: it is placed for lbase =
    next_age, as it is, with shift 0."""
    if cap is not None:
        age, next_age = min(age, cap), min(next_age, cap)
    if edge_in_frame and stop_gap:
        base = bound = next_age
    elif edge_in_frame or edge_at_stop:
        base, bound = max(next_age, age - LATE_MAX), age
    else:
        base = bound = age
    return base, bound, min(base, max(FLIP_AGE_MAX, bound - LATE_MAX))


def vote_os8(hist, phist, sync, after=None):
    """The 8x sample value (spec 4.3) as (bv, newest). ``v`` is the majority
    of the five votes ``s = hist[3], hist[2], hist[1], hist[0], sync``
    (oldest first); a bare run is exactly three votes of ``v``,
    consecutive, with the clock sample before the first of them
    (``phist``) not ``v`` and, for a run at s[0..2] or s[1..3], the clock
    sample after the last of them not ``v`` either (``after``: those of
    s[2] and s[3], ``nhist[1]`` and ``n0``; None: that test left out). A
    bare run at s[0..2] or s[1..3] gives ``!v``; one at s[2..4] (the
    newest run) gives ``v`` now and ``newest``: the next cycle's sync
    decides it. ``hist[0]`` and ``phist[0]`` are the newest."""
    votes = [hist[3], hist[2], hist[1], hist[0], sync]
    before = [phist[3], phist[2], phist[1]]
    value = int(sum(votes) >= 3)
    places = [index for index, vote in enumerate(votes) if vote == value]
    bare = len(places) == 3 and places[2] - places[0] == 2 and before[places[0]] != value
    if bare and places[0] < 2:
        if after is not None and after[places[0]] == value:
            return value, False     # the run's level holds on the clock after it
        return value ^ 1, False
    return value, bare


def glitch_filter_run(ticks, line_transitions, end_cycle=None, set_cycles=()):
    """ot_glitch_filter: transitions of line_o for given tick cycles and line_i.

    line_transitions: (cycle, level) of line_i as seen in that cycle;
    set_cycles: the cycles with set_i high (spec 4.2, "Set"). The output
    changes in the cycle after a tick that completes a flip, or in the
    cycle after the tick through ``flip_wait`` (line_o = line_i there), or
    in the cycle after a set."""
    line_in = Levels(line_transitions)
    filt = GlitchFilter()
    out = []
    tick_list = sorted(ticks)
    set_list = sorted(set(set_cycles))
    index, set_index, cycle = 0, 0, -1
    while True:
        following = tick_list[index] if index < len(tick_list) else NEVER
        if set_index < len(set_list):
            following = min(following, set_list[set_index])
        if filt.flip_wait:
            following = min(following, cycle + 1)
        if following == NEVER or (end_cycle is not None and following >= end_cycle):
            break
        cycle = following
        tick = index < len(tick_list) and tick_list[index] == cycle
        if tick:
            index += 1
        set_high = set_index < len(set_list) and set_list[set_index] == cycle
        if set_high:
            set_index += 1
        sync = line_in.at(cycle)
        out.append((cycle, filt.output(sync)))
        filt.step(sync, tick, line_in.at(cycle - 1), set_high)
        if not filt.flip_wait:
            out.append((cycle + 1, filt.line_q))
    return normalize(out)


@dataclass
class RxFrame:
    """One frame the receiver followed. A frame dropped across an arm (spec
    4.4) has ``dropped`` set; its data_done_cycle and strobe_cycle are those
    raised before the clear (-1 once suppressed), done_cycle is always -1 and
    line_done_cycle is where it would have completed. stop_tick_cycle is
    where the line brought the first stop sample tick, dropped or not."""
    start_cycle: int = 0        # HUNT -> START cycle (HUNT -> DATA at a start straight to DATA)
    # the cycle that places the start (samples, timestamp, gap flag): the
    # start cycle, or at 8x the adoption cycle W that deferred it (spec 4.3)
    place_cycle: int = -1
    data_done_cycle: int = -1   # cycle after the last data sample
    stop_tick_cycle: int = -1   # first stop sample tick, at both OVERSAMPLE values
    # stop strobe (strobe_o): the first stop sample tick at 16x, the cycle
    # after it at 8x, where the next clock sample has settled that sample
    strobe_cycle: int = -1
    # frame complete, frame_valid from the next cycle: the strobe of a
    # one-stop frame or a break, the second stop's decision cycle otherwise
    done_cycle: int = -1
    ts: int = 0                 # edge register copied at start (not corrected)
    edge_cycle: int = -1        # cycle that loaded that edge value (-1: reset value)
    dropped: int = 0
    drop_cycle: int = -1        # first ts_clear cycle from which it is dropped
    line_done_cycle: int = -1   # completion on the line, dropped or not
    data: int = 0
    parity_err: int = 0
    framing_err: int = 0        # either stop bit
    stop1_err: int = 0          # framing_o in the strobe cycle
    brk: int = 0
    gap: int = 0
    good: int = 0
    trigger: int = 0
    capt: int = 0               # stop strobe came with capture high (spec 7.3)
    hit: int = 0                # the channel's ungated hit at the strobe (hit_o)
    cfg: object = field(default=None, repr=False)


class _RxEngine:
    """One receive path, advanced event by event.

    Sources are pluggable: ticks from a phase accumulator (channel) or a list,
    the receiver's line from the glitch filter (channel) or a list, the active
    configuration from adoption (channel) or a schedule (receiver alone)."""

    def __init__(self, oversample, acc_w, ts_of, stop_ref=True):
        self.os = oversample
        self.half = oversample // 2
        self.acc_w = acc_w
        self.ts_of = ts_of
        # The rule for S, STOP_REF_RULES: True or "bound" spec 4.3's (shift
        # = bound - est); for the self-check's comparisons only, "base"
        # (shift = base - est, S from the frame's base edge) and False or
        # None (S the last stop sample tick whatever the shift).
        self.stop_ref = STOP_REF_RULES[stop_ref]
        self.frames = []
        self.dropped = []           # frames dropped across an arm, in line order
        self.false_starts = []
        # (HUNT->START cycle, lead): the 8x start estimate (spec 4.3), 0 at 16x
        self.starts = []
        # (HUNT->START cycle, shift) at 8x: bound - est of each start (the
        # shift of the rule for S, stop_ref)
        self.shifts = []
        # the 8x stop reference ticks S of the frames followed (spec 4.3)
        self.stop_ref_ticks = []
        # 8x samples settled by the next clock sample (spec 4.3): (cycle of
        # that sample, "data", bit index, value at the tick, settled value),
        # (cycle, "parity", value at the tick, settled value) or (cycle,
        # "start", that sample)
        self.late_fixes = []
        # 8x stop samples whose vote was a newest run at the tick, settled by
        # the next clock sample (spec 4.3): (decision cycle, 1 or 2 for the
        # first or second stop, value at the tick, settled value).
        self.late_stops = []
        # Completions with the last stop sample 1 on a low filtered line
        # (spec 4.3, STOP1 and STOP2), OVERSAMPLE 8: the receiver goes to
        # HUNT and sets the glitch filter (filt_set_o high in that cycle).
        # One list under three names: the cycles with filt_set_o high.
        self.set_cycles = []
        self.stop_sets = self.set_cycles
        self.stop_high_line_low = self.set_cycles
        # The 8x long start (spec 4.3 "Long start", 4.6): the ticks that arm
        # long_start, the long starts (cycle, base, START or DATA) and the
        # cycles that refused one (base 6 with the tick sample of Y + 6, the
        # arming tick's, high).
        self.long_arms = []
        self.long_starts = []
        self.long_refused = []
        # The 8x long starts that keep the start edge in reserve (long_alt,
        # spec 4.3 "Which edge Y is"): (cycle placing it, its
        # re-qualification tick, "B": passed there, placed for the next
        # edge; "newest": left to the next clock sample, placed for B or a
        # false start one cycle later; "A": read 1, turned to DATA placed
        # for the start edge), or (cycle placing it, the cycle that cleared
        # it, "dropped") for a deferral dropped without enable.
        self.long_alts = []
        # 8x deferred starts (spec 4.3 HUNT, "Deferred start"), one dict per
        # adoption cycle W that deferred one: place (W), end (the cycle that
        # started it, refused it or dropped it; -1 while pending), how
        # ("START", "DATA": straight to DATA on the re-qualification tick,
        # "false_start" there, "disabled": a cycle without enable),
        # held_ticks (ticks counted in later adoption cycles), start_tick (a
        # tick counted in the start cycle to START)
        self.defers = []
        # 8x HUNT cycles with a start straight to DATA (a deferred start's
        # re-qualification tick, whatever it reads; a long start to DATA):
        # idle_o 0 in them, no adoption of a change (spec 2.3, 4.5)
        self.firm_cycles = []
        self.state_changes = [(-1, HUNT)]
        self.adopt_cycles = []
        self.adopt_changed = []     # per adoption: the settings changed
        self.line_changes = []

    # ------------------------------------------------------------- the loop
    def run(self, end_cycle, ticks=None, line=None, sync=None, cfg_schedule=None,
            pending=None, hit_at=None, hit_of=None, acc=None, ts_clear=(), adopt_at=(),
            capture_at=None, fire_at=None, low_long=None):
        """Exactly one of (ticks, acc) and one of (line, filter from sync);
        exactly one of (cfg_schedule, pending). ts_clear: every cycle in which
        ts_clear_i is high (three per arm at the top level, spec 4.4).
        adopt_at: cycles with adopt_i high (receiver alone; the channel
        computes its own adoptions from ``pending``). capture_at(cycle): the
        controller's capture signal (None: 0); fire_at(cycle): its fire flop,
        which gates the hit into the frame's trigger field (None: 1).
        low_long: Levels of low_long_i (receiver alone); with ``acc`` the
        channel's low-run measure gives it (spec 4.6); with neither it is 0."""
        adopt_in = set(adopt_at)
        adopt_list = sorted(adopt_in)
        clear_list = sorted(set(ts_clear))
        clear_set = set(clear_list)
        tick_list = ticks
        tick_index = 0
        sync_levels = sync
        sync_falls = sync_levels.falls()
        fall_index = 0
        line_levels = line            # None: the glitch filter drives the line
        cfg_cycles = [cycle for cycle, _ in cfg_schedule] if cfg_schedule else []
        pend_cycles = [cycle for cycle, _ in pending] if pending else []

        state, tcnt, bit_index = HUNT, 0, 0
        data, parity_bit = 0, 0
        filt = GlitchFilter()
        idle_ticks, edge_reg = 0, 0
        # 8x vote: hist[0] the newest tick sample, phist[k] the clock sample
        # before hist[k], hist_ticks the cycles of hist[0] and hist[1] (None
        # before the first ticks), whose next cycles' sync are the clock
        # samples after them (nhist: n0 and nhist[1], reset 1); age counts
        # ticks from the first tick at or after the start edge the edge
        # register takes, whatever it samples (edge_new: it loaded and no
        # tick has taken it yet), next_age from the one at or after the next
        # edge (next_wait: the register loaded and no tick has taken a next
        # edge since; next_new: one fell and no tick has taken it yet)
        hist, phist, age, edge_new = [1, 1, 1, 1], [1, 1, 1, 1], AGE_SAT, False
        hist_ticks = [None, None]
        next_age, next_wait, next_new = AGE_SAT, False, False
        # Where the start edge lies against the stop reference tick S of the
        # frame (the tick of its last stop bit with tcnt == OS-1 - shift),
        # decided on the tick that resets age; stop_recent: the last tick
        # was S; stop_passed: S has come in the frame followed (the receiver
        # is past it); stop_gap: sync high on S or on the tick after it;
        # shift: bound - est of the frame, from its HUNT->START cycle.
        edge_in_frame, edge_at_stop, stop_recent, stop_gap = False, False, False, False
        stop_passed, shift = False, 0
        # A newest run decided by the next cycle's sync (spec 4.3): None,
        # ("data", bit), ("parity",) or ("start",).
        late_fix = None
        # An 8x stop sample taken at its tick and decided in the next cycle
        # (spec 4.3): None or (1 or 2 for the first or second stop, the vote
        # kept at the tick, whether it was a newest run).
        stop_due = None
        # Spec 4.4: the edge register's value is stale once a ts_clear cycle
        # came in or after the cycle that loaded it; a frame is stale once it
        # started on a stale value or a ts_clear cycle came while it runs. A
        # stale frame raises nothing more from that cycle on.
        edge_cycle, edge_stale = -1, -1     # edge_stale: the clear that staled it
        # Spec 4.4: tick samples of the present high run of sync, whether that
        # run began on a clock before its first tick sample, and the lock a
        # load sets until the line has passed the filter high again.
        high_ticks, high_early, edge_lock = HIGH_TICKS_MAX, 1, 0
        # 8x long start (spec 4.3, 4.6): the channel's low-run measure (with
        # ``acc``), long_seen (long in a cycle since the last tick),
        # long_start (1 in the cycle after its arming tick in HUNT); the 8x
        # idle gap: gap_early (the gap condition in the cycle after the tick
        # that made age 2, in every state) and gap_due (this cycle is that
        # cycle). The 8x deferred start (spec 4.3): defer, set by the
        # adoption cycle that places a start it holds; its timing runs on in
        # tcnt while the receiver stays in HUNT. long_alt: the long start
        # placed keeps its start edge in reserve, until its
        # re-qualification tick (spec 4.3, "Which edge Y is").
        measure = LowRun() if acc is not None and self.os == 8 else None
        long_seen, long_start, gap_early, gap_due = False, False, False, False
        defer, long_alt = False, False
        frame = None
        last_adopt = -1
        if cfg_schedule is not None:
            cfg = cfg_schedule[0][1] if cfg_cycles[0] <= -1 else None
        else:
            cfg = None
        cfg_index = 0
        active = None
        if pending is not None:
            from model.ot_types import ChCfg
            active = ChCfg()          # reset configuration until the first adoption
        next_tick = NEVER
        if acc is not None:
            next_tick = acc.next_tick_after(-1)
        elif tick_list:
            next_tick = tick_list[0]

        def stop_strobe(frame, cfg, data, parity_bit, stop_sample, line_now, cycle):
            """The stop strobe (spec 4.3 STOP1, 4.5): classification, the hit,
            trigger and capt of this cycle; returns the next state."""
            self._classify(frame, cfg, data, parity_bit, stop_sample)
            if frame.dropped:
                frame.trigger = 0       # no strobe: no hit, no trigger
            elif hit_at is not None:
                frame.trigger = int(bool(hit_at(cycle)))
            else:
                if hit_of is not None:
                    frame.hit = int(bool(hit_of(frame, self)))
                else:
                    frame.hit = int(bool(cfg.trig_parity_en and frame.parity_err)
                                    or bool(cfg.trig_framing_en and frame.stop1_err)
                                    or bool(cfg.trig_break_en and frame.brk))
                fire = 1 if fire_at is None else int(bool(fire_at(cycle)))
                frame.trigger = frame.hit & fire
            if not frame.dropped and capture_at is not None:
                frame.capt = int(bool(capture_at(cycle)))
            if not frame.dropped:
                frame.strobe_cycle = cycle
            if frame.brk:
                self._complete(frame, cycle)
                return BREAK_WAIT
            if cfg.two_stop:
                return STOP2
            following = self._after_frame(stop_sample, line_now, cycle)
            self._complete(frame, cycle)
            return following

        def alt_outcome(newest, bv):
            """The re-qualification of a long start with its start edge in
            reserve, in this cycle (spec 4.3, "Which edge Y is"): "newest"
            (left to the next clock sample, as for any start), "B" (read 0:
            placed for the next edge) or "A" (read 1 at the tick: to DATA
            placed for the start edge); recorded in long_alts."""
            outcome = "newest" if newest else "A" if bv else "B"
            self.long_alts[-1][1:] = [cycle, outcome]
            return outcome

        def second_stop(frame, stop_sample, line_now, cycle):
            """The second stop decision (spec 4.3 STOP2); returns the next state."""
            if stop_sample == 0:
                frame.framing_err = 1
            following = self._after_frame(stop_sample, line_now, cycle)
            self._complete(frame, cycle)
            return following

        cycle = 0
        while cycle < end_cycle:
            # -- inputs and flops in this cycle
            if cfg_schedule is not None:
                while cfg_index < len(cfg_cycles) and cfg_cycles[cfg_index] <= cycle:
                    cfg = cfg_schedule[cfg_index][1]
                    cfg_index += 1
                cur_cfg = cfg
            else:
                cur_cfg = active
            tick = cycle == next_tick
            sync_now = sync_levels.at(cycle)
            line_now = filt.output(sync_now) if line_levels is None else line_levels.at(cycle)
            # -- low_long_i (spec 4.6): the channel's measure, stepped in every
            # cycle this loop looks at (each fall of sync and each tick among
            # them, where its flops change), or the input given
            long_now = 0
            sync_fall = fall_index < len(sync_falls) and sync_falls[fall_index] == cycle
            if measure is not None:
                if sync_now:
                    measure.prev = 1        # no run: long 0, only prev moves
                else:
                    # every fall of sync is looked at: prev is 1 only there
                    long_now = measure.step(0, int(tick), acc.acc_at(cycle), int(sync_fall))
            elif low_long is not None and self.os == 8:
                long_now = low_long.at(cycle)
            # the idle count of this cycle, whose gap condition a start
            # latches and gap_early loads (spec 4.3, "Idle gap")
            idle_flop = idle_ticks
            # -- sample value (spec 4.3): the filtered line at 16x; at 8x the
            # vote of this cycle's synchronized line and the four tick
            # samples before it
            if self.os == 8:
                after = [1 if tick_at is None else sync_levels.at(tick_at + 1)
                         for tick_at in (hist_ticks[1], hist_ticks[0])]
                bv, newest = vote_os8(hist, phist, sync_now, after)
            else:
                bv, newest = line_now, False
            # -- the newest run of the last sample tick, decided by this
            # cycle's sync (spec 4.3, OVERSAMPLE 8)
            late_false_start = False
            if late_fix is not None:
                if late_fix[0] == "data":
                    self.late_fixes.append((cycle, "data", late_fix[1],
                                            (data >> late_fix[1]) & 1, sync_now))
                    data = (data & ~(1 << late_fix[1])) | (sync_now << late_fix[1])
                    if frame is not None and bit_index >= cur_cfg.data_bits:
                        frame.data = data
                elif late_fix[0] == "parity":
                    self.late_fixes.append((cycle, "parity", parity_bit, sync_now))
                    parity_bit = sync_now
                else:
                    self.late_fixes.append((cycle, "start", sync_now))
                    late_false_start = sync_now == 1
                late_fix = None
            # -- the stop sample of the last tick, at 8x decided in this cycle
            stop_now, stop_due = stop_due, None
            if sync_fall:
                fall_index += 1
            clear = cycle in clear_set
            # -- a start straight to DATA in HUNT at 8x (spec 4.3, HUNT): a
            # deferred start on its re-qualification tick, whatever that
            # reads, or a long start to DATA (lbase = next_age 6 or 7, its
            # re-qualification holding); no idle point (spec 2.3, 4.5)
            firm = False
            if self.os == 8 and state == HUNT and cur_cfg.enable:
                if defer:
                    firm = bool(tick) and tcnt == self.half - 1
                elif line_now == 1 and long_start:
                    firm = REQUAL_AGE <= next_age <= LONG_BASE_MAX \
                        and not (next_age == REQUAL_AGE and hist[0])
            if firm:
                self.firm_cycles.append(cycle)
            # -- adoption (spec 2.3): adopt = pend & (idle | same); only a
            # changing adoption (adopt_i of the receiver alone) holds HUNT,
            # and none in a cycle with a start straight to DATA (not idle;
            # adopt_i ignored there)
            adopting, adopt_cfg = False, None
            holds_start = cycle in adopt_in and not firm
            if pending is not None:
                index = bisect_right(pend_cycles, cycle) - 1
                if index >= 0 and pend_cycles[index] > last_adopt:
                    adopt_cfg = clamp_ch_cfg(pending[index][1], self.acc_w)
                    same = adopt_cfg == active
                    adopting = (state in IDLE_STATES and not firm) or same
                    holds_start = adopting and not same

            new_state = state
            # started: this cycle starts a frame (leaves HUNT for it);
            # placed: it places one (its start, or the adoption cycle that
            # defers it); defer_q: the flop in this cycle
            started, placed, defer_q = False, False, defer
            # the frame's stop reference tick S (spec 4.3): the tick of its
            # last stop bit (the first stop's with one stop bit, the
            # second's with two) on which tcnt == OS-1 - shift, its last stop
            # sample tick for the frame placed at its bound edge. The strobe
            # and second-stop decision cycles (tcnt 0) and a late false
            # start's cycle hold no such tick.
            ref_tcnt = self.os - 1 - shift
            stop_ref_tick = (self.os == 8 and tick and stop_now is None
                             and not late_false_start and not stop_passed
                             and tcnt == ref_tcnt
                             and (state == STOP2 or (state == STOP1 and not cur_cfg.two_stop)))
            # -- edge register (spec 4.4): a falling edge while edge_lock is 0,
            # in every state; a load in a ts_clear cycle is stale too. A load
            # sets the lock; a cycle with sync high clears it when high_ticks
            # is 3, or on a tick with high_ticks 2 and high_early (the third
            # tick sample of a run that began on a clock before the first); a
            # cycle with sync low clears high_ticks, a tick counts it up, and
            # the run's first tick sample loads high_early with the clock
            # sample before it. A disabled channel has no ticks to judge a
            # high run by: the lock is 0 after each of its cycles, so the
            # first start edge after an enable is taken.
            # At 8x a frame completion (the last stop decision, not a break)
            # with its stop sample 1 on a low filtered line sets the glitch
            # filter and clears the lock, and a falling edge in that cycle
            # loads (spec 4.2 "Set", 4.3 STOP1, 4.4); the load sets the lock.
            set_now = False
            if self.os == 8 and stop_now is not None and not late_false_start:
                which, kept, late = stop_now
                last_stop = which == 2 or not cur_cfg.two_stop
                set_now = last_stop and (sync_now if late else kept) == 1 and line_now == 0
            edge_load = sync_fall and (not edge_lock or set_now)
            run_passed = sync_now == 1 and (
                high_ticks == HIGH_TICKS_MAX
                or (tick and high_ticks == HIGH_TICKS_MAX - 1 and high_early))
            if not cur_cfg.enable:
                new_lock = 0
            elif edge_load:
                new_lock = 1
            elif run_passed or set_now:
                new_lock = 0
            else:
                new_lock = edge_lock
            if sync_now == 0:
                new_high = 0
            elif tick:
                new_high = min(high_ticks + 1, HIGH_TICKS_MAX)
            else:
                new_high = high_ticks
            if tick and sync_now == 1 and high_ticks == 0:
                high_early = sync_levels.at(cycle - 1)
            if edge_load:
                new_edge = self.ts_of(cycle) % (1 << TS_W)
                new_edge_cycle, new_edge_stale = cycle, cycle if clear else -1
            else:
                new_edge = edge_reg
                new_edge_cycle = edge_cycle
                new_edge_stale = edge_stale if edge_stale >= 0 or not clear else cycle
            # (a deferred start is in progress from the cycle that places it)
            if clear and frame is not None and (state not in (HUNT, LINE_WAIT, BREAK_WAIT)
                                                or defer) \
                    and not frame.dropped:
                frame.dropped, frame.drop_cycle = 1, cycle
            # -- receiver (spec 4.3)
            nbits = cur_cfg.data_bits
            if late_false_start:
                # the start's newest run ended on its tick: a false start here
                self.false_starts.append(cycle)
                idle_ticks = 0
                frame = None
                new_state = HUNT
            elif stop_now is not None:
                # 8x (spec 4.3): the cycle after a stop sample tick decides
                # it, settled or not; the stop strobe of the first stop bit
                # and the decision cycle of the second
                which, kept, late = stop_now
                stop_sample = sync_now if late else kept
                if late:
                    self.late_stops.append((cycle, which, kept, sync_now))
                if which == 1:
                    new_state = stop_strobe(frame, cur_cfg, data, parity_bit, stop_sample,
                                            line_now, cycle)
                    # a tick here counts towards the second stop sample,
                    # which stays one bit after the first
                    tcnt = 1 if tick and new_state == STOP2 else 0
                else:
                    new_state = second_stop(frame, stop_sample, line_now, cycle)
                    tcnt = 0
            elif state == HUNT:
                if tick and line_now == 1:
                    idle_ticks = min(idle_ticks + 1, IDLE_TICKS_MAX)
                start_kind = None
                if defer:
                    # 8x deferred start (spec 4.3, HUNT): its timing runs on
                    # in tcnt, a tick counted as in START; the
                    # re-qualification tick is taken here (straight to DATA,
                    # or a false start); any other cycle without an adoption
                    # starts it to START, its tick counted
                    record = self.defers[-1]
                    # a long start with its start edge in reserve turns to
                    # DATA placed for that edge on a 1 read at the tick
                    requal_alt = alt_outcome(newest, bv) if firm and long_alt else None
                    if firm:
                        long_alt = False
                    if not cur_cfg.enable:
                        defer, tcnt, frame = False, 0, None
                        record.update(end=cycle, how="disabled")
                        if line_now == 0:
                            new_state = LINE_WAIT
                    elif firm and not newest and bv == 1 and requal_alt != "A":
                        self.false_starts.append(cycle)
                        idle_ticks = 0
                        defer, tcnt, frame = False, 0, None
                        record.update(end=cycle, how="false_start")
                    elif firm:
                        # a vote left to the next clock sample settles as in START
                        new_state, tcnt, bit_index = DATA, 0, 0
                        if newest:
                            late_fix = ("start",)
                        elif requal_alt == "A":
                            tcnt = LONG_ALT_TCNT
                    elif holds_start:
                        if tick:
                            tcnt = (tcnt + 1) % self.os
                            record["held_ticks"] += 1
                    else:
                        new_state = START
                        if tick:
                            tcnt = (tcnt + 1) % self.os
                            record["start_tick"] = True
                    if new_state in (START, DATA):
                        started, defer = True, False
                        record.update(end=cycle, how=STATE_NAMES[new_state])
                        frame.start_cycle, frame.cfg = cycle, cur_cfg
                        idle_ticks = 0
                        data = 0
                else:
                    tcnt = 0
                    if not cur_cfg.enable and line_now == 0:
                        # a channel enabled while its line is low starts on a real edge
                        new_state = LINE_WAIT
                    elif cur_cfg.enable and line_now == 0 and (self.os == 8 or not holds_start):
                        start_kind = "flip"
                    elif self.os == 8 and cur_cfg.enable and long_start:
                        # a long start on a high filtered line (spec 4.3):
                        # placed for Y, the start bit's own edge, lbase =
                        # next_age ticks back (as it is, not capped), which
                        # must lie within the bit count; past tick Y + 6
                        # only if its tick sample was low, which for lbase 6
                        # is the arming tick's (hist[0]) and for 7 lies in
                        # the long run itself
                        if next_age > LONG_BASE_MAX:
                            pass
                        elif next_age != REQUAL_AGE or hist[0] == 0:
                            start_kind = "long"
                        else:
                            self.long_refused.append(cycle)
                # 8x: an adoption cycle that holds a start places it there
                # (spec 4.3, "Deferred start"); at 16x it holds it off
                deferred = start_kind is not None and holds_start
                if start_kind is not None:
                    placed = True
                    frame = RxFrame(start_cycle=-1 if deferred else cycle, place_cycle=cycle,
                                    ts=edge_reg, edge_cycle=edge_cycle, cfg=cur_cfg)
                    if edge_stale >= 0 or clear:
                        frame.dropped = 1
                        frame.drop_cycle = edge_stale if edge_stale >= 0 else cycle
                    # samples placed for the edge the start edge's place
                    # picks, moved towards the flip from one long before
                    # it, but no more than two ticks past the bound (spec
                    # 4.3), the ages capped at 7; a long start places them
                    # for the start bit's own edge, lbase = next_age ticks
                    # back, shift 0 (and keeps the start edge in reserve
                    # where that edge may be either, long_alt)
                    if start_kind == "long":
                        base = bound = place = next_age
                        if next_age == FILTER_DELAY and age == LONG_ALT_AGE:
                            long_alt = True
                            self.long_alts.append([cycle, -1, None])
                    else:
                        base, bound, place = start_placement(age, next_age, edge_in_frame,
                                                             edge_at_stop, stop_gap)
                    # an 8x start later than a clean start bit's flip (age
                    # above 2: a flip delayed by a pulse in the start bit, or
                    # a long start) takes the gap flag where that flip would
                    # have come
                    late_start = self.os == 8 and age > FILTER_DELAY
                    frame.gap = int(gap_early if late_start else (
                        cur_cfg.idle_gap != 0 and idle_flop >= cur_cfg.idle_gap * self.os))
                    entered = START
                    lead = place - FILTER_DELAY if self.os == 8 else 0
                    self.starts.append((cycle, lead))
                    if self.os == 8:
                        # the frame's S is its last stop sample tick for
                        # the frame placed at its bound edge
                        shift, stop_passed = bound - place, False
                        assert 0 <= shift <= SHIFT_MAX, f"8x shift {shift} in cycle {cycle}"
                        if self.stop_ref == "base":
                            shift = base - place
                        elif self.stop_ref is None:
                            shift = 0
                        self.shifts.append((cycle, shift))
                        if start_kind == "long" and place >= REQUAL_AGE:
                            # tick Y + 6 has passed: straight to DATA, counting
                            # the ticks since it (never deferred: no idle point)
                            assert not deferred, f"8x long start to DATA deferred in {cycle}"
                            entered, bit_index = DATA, 0
                            tcnt = place - REQUAL_AGE
                        else:
                            # a negative lead starts tcnt a full bit count short
                            assert LEAD_MIN <= lead <= LEAD_MAX, \
                                f"8x lead {lead} in the HUNT->START cycle {cycle}"
                            tcnt = lead % self.os
                        if start_kind == "long":
                            self.long_starts.append((cycle, base, entered))
                    if deferred:
                        # W's tick is not counted; the idle count runs on
                        # until the start cycle clears it
                        defer = True
                        self.defers.append(dict(place=cycle, end=-1, how=None, held_ticks=0,
                                                start_tick=False))
                    else:
                        started = True
                        idle_ticks = 0
                        data = 0
                        new_state = entered
            elif state == LINE_WAIT:
                # A frame ended on a low stop sample: wait for the line to
                # rise, in any cycle (not only on ticks), so that the low
                # rest of that stop bit is never taken for a start bit.
                tcnt = 0
                if line_now == 1:
                    new_state = HUNT
            elif tick:
                if state == START:
                    if tcnt == self.half - 1:
                        # a long start with its start edge in reserve
                        # (long_alt): a 1 read at the tick turns it to DATA
                        # placed for that edge, a newest run is left to the
                        # next clock sample as for any start
                        requal_alt = alt_outcome(newest, bv) if long_alt else None
                        long_alt = False
                        if newest:
                            new_state, tcnt, bit_index = DATA, 0, 0
                            late_fix = ("start",)
                        elif bv == 0:
                            new_state, tcnt, bit_index = DATA, 0, 0
                        elif requal_alt == "A":
                            new_state, tcnt, bit_index = DATA, LONG_ALT_TCNT, 0
                        else:
                            self.false_starts.append(cycle)
                            idle_ticks = 0
                            frame = None
                            new_state = HUNT
                    else:
                        # wraps at OVERSAMPLE-1 after a negative 8x lead
                        tcnt = (tcnt + 1) % self.os
                elif tcnt != self.os - 1:
                    if state == BREAK_WAIT and line_now == 0:
                        tcnt = 0
                    else:
                        tcnt += 1
                elif state == DATA:
                    data |= bv << bit_index
                    if newest:
                        late_fix = ("data", bit_index)
                    tcnt = 0
                    bit_index += 1
                    if bit_index == nbits:
                        frame.data = data
                        if not frame.dropped and cycle + 1 in clear_set:
                            # a clear in the data_done cycle itself drops it too
                            frame.dropped, frame.drop_cycle = 1, cycle + 1
                        if not frame.dropped:
                            frame.data_done_cycle = cycle + 1
                        new_state = STOP1 if cur_cfg.parity == PAR_NONE else PARITY
                elif state == PARITY:
                    parity_bit = bv
                    if newest:
                        late_fix = ("parity",)
                    tcnt = 0
                    new_state = STOP1
                elif state in (STOP1, STOP2):
                    # a stop sample tick: decided here at 16x; at 8x the vote
                    # and whether it is a newest run are kept for the next cycle
                    tcnt = 0
                    if state == STOP1:
                        frame.stop_tick_cycle = cycle
                    if self.os == 8:
                        stop_due = (1 if state == STOP1 else 2, bv, newest)
                    elif state == STOP1:
                        new_state = stop_strobe(frame, cur_cfg, data, parity_bit, bv, line_now,
                                                cycle)
                    else:
                        new_state = second_stop(frame, bv, line_now, cycle)
                elif state == BREAK_WAIT:
                    # tcnt == OS-1 here: the OS-th consecutive high tick, or low
                    if line_now == 1:
                        new_state = HUNT
                    tcnt = 0
            assert set_now == (bool(self.set_cycles) and self.set_cycles[-1] == cycle), \
                f"set decided apart from the completion in cycle {cycle}"
            edge_reg, edge_cycle, edge_stale = new_edge, new_edge_cycle, new_edge_stale
            # The cycle after high_ticks reaches 3 under a lock decides the
            # release: it must be looked at.
            lock_due = bool(new_lock) and new_high == HIGH_TICKS_MAX and high_ticks != new_high
            # the lock of this cycle, which a long start's arming tick reads
            lock_flop = edge_lock
            high_ticks, edge_lock = new_high, new_lock
            # -- 8x vote registers: every tick, in every state
            if self.os == 8:
                # the start edge's first tick, whatever it samples
                raw_edge = edge_load or edge_new
                # the next edge: a falling edge on a high filtered line that
                # the lock keeps out of the edge register, the first after
                # the start edge (next_wait)
                next_fall = sync_fall and line_now == 1 and not edge_load
                next_edge = next_wait and (next_fall or next_new)
                if tick and raw_edge:
                    # the start edge's place against the stop reference tick:
                    # on S or the tick after it, else before S (in the frame,
                    # S not yet come), else later
                    edge_at_stop = stop_ref_tick or stop_recent
                    edge_in_frame = not edge_at_stop and not stop_passed \
                        and state in (DATA, PARITY, STOP1, STOP2)
                elif edge_load:
                    edge_in_frame = edge_at_stop = False
                if tick:
                    age = 0 if raw_edge else min(age + 1, AGE_SAT)
                    next_age = 0 if raw_edge or next_edge else min(next_age + 1, AGE_SAT)
                    hist = [sync_now] + hist[:3]
                    phist = [sync_levels.at(cycle - 1)] + phist[:3]
                    hist_ticks = [cycle, hist_ticks[0]]
                    if stop_ref_tick:
                        stop_gap = sync_now == 1
                        stop_passed = True
                        self.stop_ref_ticks.append(cycle)
                    elif stop_recent:
                        stop_gap = stop_gap or sync_now == 1
                    stop_recent = stop_ref_tick
                if tick and raw_edge:
                    edge_new = False
                elif edge_load:
                    edge_new = True
                if edge_load:
                    next_wait, next_new = True, False
                elif tick and next_edge:
                    next_wait, next_new = False, False
                elif next_fall and next_wait:
                    next_new = True
                # idle gap (spec 4.3): gap_early loads in the cycle after the
                # tick that made age 2, in every state. Long start (spec
                # 4.3): long_start is 1 only in the cycle after a tick in
                # HUNT with enable and no defer that starts and places no
                # frame, after a long low run, with the edge register locked
                # (a run that began on a disabled channel leaves it clear);
                # an adoption in that cycle defers its start like any other
                if gap_due:
                    gap_early = bool(cur_cfg.idle_gap != 0
                                     and idle_flop >= cur_cfg.idle_gap * self.os)
                gap_due = bool(tick) and age == FILTER_DELAY
                long_start = bool(tick) and state == HUNT and bool(cur_cfg.enable) \
                    and not defer_q and not started and not placed \
                    and bool(long_now or long_seen) and bool(lock_flop)
                if long_start:
                    self.long_arms.append(cycle)
                long_seen = not tick and bool(long_seen or long_now)

            # -- glitch filter (spec 4.2), channel only: a tick or a
            # flip_wait cycle steps it; the cycle after either is looked at
            line_changed = False
            if line_levels is None and (tick or filt.flip_wait or set_now):
                filt.step(sync_now, tick, sync_levels.at(cycle - 1), set_now)
                line_next = filt.output(sync_levels.at(cycle + 1))
                line_changed = line_next != line_now or bool(filt.flip_wait)
                if line_next != line_now:
                    self.line_changes.append((cycle + 1, line_next))

            # -- next tick, from the increment used so far
            if tick:
                if acc is not None:
                    next_tick = acc.next_tick_after(cycle)
                else:
                    tick_index += 1
                    next_tick = tick_list[tick_index] if tick_index < len(tick_list) else NEVER

            # -- adoption takes effect at the end of the cycle, channel only
            cfg_changed = False
            if pending is not None and adopting:
                changed_settings = adopt_cfg != active
                active = adopt_cfg
                last_adopt = cycle
                self.adopt_cycles.append(cycle)
                self.adopt_changed.append(changed_settings)
                cfg_changed = True
                # baud_inc holds the new value from the next cycle on; a
                # tick in that cycle came from the old increment
                keep = next_tick if next_tick <= cycle + 1 else None
                acc.set_inc(cycle + 1, active.baud_inc)
                next_tick = keep if keep is not None else acc.next_tick_after(cycle + 1)

            # long_alt clears in a cycle that leaves neither START nor a
            # deferral pending (its re-qualification tick cleared it above)
            if long_alt and new_state != START and not defer:
                long_alt = False
                self.long_alts[-1][1:] = [cycle, "dropped"]
            if new_state != state:
                self.state_changes.append((cycle + 1, new_state))
            # a deferred start may start in any later cycle: each is looked
            # at, and the one after its end (a copy held off by a cycle with
            # a start straight to DATA is adopted there)
            changed = new_state != state or line_changed or cfg_changed or holds_start \
                or defer or defer_q or firm
            changed = changed or lock_due or late_fix is not None or stop_due is not None
            # the long start's cycle, gap_early's, and a cycle that may set
            # long_seen after a long tick, must be looked at
            changed = changed or long_start or gap_due or bool(long_now and tick)
            state = new_state

            # -- the next cycle in which anything can happen
            if changed:
                cycle += 1
                continue
            candidates = [next_tick]
            clear_index = bisect_right(clear_list, cycle)
            if clear_index < len(clear_list):
                candidates.append(clear_list[clear_index])
            if fall_index < len(sync_falls):
                candidates.append(sync_falls[fall_index])
            if line_levels is not None:
                candidates.append(line_levels.next_change_after(cycle))
            if cfg_schedule is not None and cfg_index < len(cfg_cycles):
                candidates.append(cfg_cycles[cfg_index])
            if pending is not None:
                index = bisect_right(pend_cycles, cycle)
                if index < len(pend_cycles):
                    candidates.append(pend_cycles[index])
            adopt_index = bisect_right(adopt_list, cycle)
            if adopt_index < len(adopt_list):
                candidates.append(adopt_list[adopt_index])
            if low_long is not None and self.os == 8:
                candidates.append(low_long.next_change_after(cycle))
            if measure is not None and not sync_now and not long_now \
                    and measure.run_ticks == LOW_RUN_PHASE_TICKS and acc.inc:
                # two ticks into a low run: long from the first cycle whose
                # phase is back at the run's, if no tick comes first
                first = cycle + 1
                behind = measure.run_acc - acc.acc_at(first)
                candidates.append(first + max(0, -(-behind // acc.inc)))
            following = min(candidates)
            cycle = max(cycle + 1, following) if following != NEVER else end_cycle
        self.long_alts[:] = [tuple(item) for item in self.long_alts]
        # the filtered line the receiver saw: the filter's output, or the
        # line given
        self.line_transitions = normalize(self.line_changes) if line_levels is None \
            else list(line_levels.transitions)
        return self.frames

    # ------------------------------------------------------------- helpers
    def _after_frame(self, stop_sample, line_now, cycle):
        """The state after a completed frame (spec 4.3, STOP1 and STOP2):
        HUNT with the last stop sample 1, LINE_WAIT with it 0. At 8x the
        vote can read the last stop bit high before the filter has passed
        it; the completion then sets the filter (a set cycle)."""
        if stop_sample == 1 and line_now == 0:
            assert self.os == 8, f"a 16x stop sample 1 on a low line in cycle {cycle}"
            self.set_cycles.append(cycle)
        return HUNT if stop_sample == 1 else LINE_WAIT

    @staticmethod
    def _classify(frame, cfg, data, parity_bit, stop_sample):
        """Strobe-cycle classification (spec 4.3, STOP1)."""
        has_parity = cfg.parity != PAR_NONE
        ones = bin(data).count("1") + (parity_bit if has_parity else 0)
        parity_wrong = has_parity and (ones % 2 != (0 if cfg.parity == 1 else 1))
        frame.brk = int(data == 0 and (not has_parity or parity_bit == 0)
                        and stop_sample == 0)
        frame.stop1_err = int(stop_sample == 0 and not frame.brk)
        frame.framing_err = frame.stop1_err
        frame.parity_err = int(parity_wrong and not frame.brk)

    def _complete(self, frame, cycle):
        frame.line_done_cycle = cycle
        frame.good = int(not (frame.parity_err or frame.framing_err or frame.brk))
        if frame.dropped:
            self.dropped.append(frame)      # no done: no history change, no record
        else:
            frame.done_cycle = cycle
            self.frames.append(frame)

    def state_at(self, cycle):
        cached = getattr(self, "_change_cycles", None)
        if cached is None or len(cached) != len(self.state_changes):
            cached = self._change_cycles = [c for c, _ in self.state_changes]
        index = bisect_right(cached, cycle)
        return self.state_changes[index - 1][1]

    def idle_at(self, cycle):
        """idle_o in ``cycle`` (spec 4.5): the receiver in HUNT, BREAK_WAIT or
        LINE_WAIT, except an 8x HUNT cycle with a start straight to DATA."""
        firm = getattr(self, "_firm_set", None)
        if firm is None or len(firm) != len(self.firm_cycles):
            firm = self._firm_set = set(self.firm_cycles)
        return self.state_at(cycle) in IDLE_STATES and cycle not in firm


class RxModel:
    """One channel: synchronizer, tick generator, glitch filter, receiver and
    configuration adoption, from raw rx_i transitions."""

    def __init__(self, oversample=16, acc_w=ACC_W):
        assert ACC_W_MIN <= acc_w <= ACC_W_MAX, f"ACC_W {acc_w} outside 16..32"
        self.oversample = oversample
        self.acc_w = acc_w
        self.pending = []
        self.adopt_cycles = []
        self.dropped = []
        self.engine = None
        # the rule for S (STOP_REF_RULES; other than spec 4.3's for the
        # self-check's comparisons only)
        self._stop_ref = True

    def set_cfg(self, cycle, ch_cfg):
        """ch_cfg (raw) is the pending copy, with its flag set, from ``cycle`` on."""
        self.pending.append((cycle, copy.deepcopy(ch_cfg)))
        self.pending.sort(key=lambda item: item[0])

    def run(self, transitions, end_cycle, ts_of=lambda c: c, hit_of=None, ts_clear_cycles=(),
            arm_cycles=(), capture_at=None, fire_at=None):
        """transitions: (cycle, level) held by the first synchronizer flop from
        that cycle on (rx_i at the edge starting it); the line is 1 before.
        hit_of(frame, engine), if given, decides the trigger flag at the strobe;
        otherwise only the error-trigger enables count (no pattern match).
        ts_clear_cycles: every cycle in which ts_clear_i is high, as given
        (a caller modelling the controller passes arm_start, arm_start + 1
        and arm_start + 2); arm_cycles: arm_start cycles, each expanded to
        that window by ts_clear_window; both may be given. The frames
        returned are the completed ones (done_cycle set); frames dropped
        across an arm are in ``self.dropped`` and make no history change. A
        completed frame still in the frame register during ts_clear is
        discarded too (spec 4.4): that depends on frame_ready, so the caller
        applies FrameRegister (or the packer model) to the frames returned;
        ``self.ts_clear`` holds the cycles used. capture_at(cycle): capture_i
        (None: 0), giving each frame's ``capt``; fire_at(cycle): fire_i (None:
        1): a frame's ``hit`` is the ungated hit, its ``trigger`` hit & fire.
        ``self.adopt_changed`` tells, per adoption, whether it changed the
        settings (spec 2.3)."""
        self.ts_clear = sorted(set(ts_clear_cycles) | set(ts_clear_window(arm_cycles)))
        meta = normalize(transitions)
        # The second flop (sync) takes the first one's value one edge later.
        sync = Levels([(cycle + 1, level) for cycle, level in meta])
        self.engine = _RxEngine(self.oversample, self.acc_w, ts_of, self._stop_ref)
        acc = PhaseAccumulator(self.acc_w, 0)
        frames = self.engine.run(end_cycle, sync=sync, pending=self.pending,
                                 acc=acc, hit_of=hit_of, ts_clear=self.ts_clear,
                                 capture_at=capture_at, fire_at=fire_at)
        self.adopt_cycles = self.engine.adopt_cycles
        self.adopt_changed = self.engine.adopt_changed
        self.dropped = self.engine.dropped
        self.false_starts = self.engine.false_starts
        self.starts = self.engine.starts
        self.shifts = self.engine.shifts
        self.stop_ref_ticks = self.engine.stop_ref_ticks
        self.late_fixes = self.engine.late_fixes
        self.late_stops = self.engine.late_stops
        self.line_changes = self.engine.line_changes
        self.line_transitions = self.engine.line_transitions
        self.set_cycles = self.engine.set_cycles
        self.stop_sets = self.engine.stop_sets
        self.stop_high_line_low = self.engine.stop_high_line_low
        self.long_arms = self.engine.long_arms
        self.long_starts = self.engine.long_starts
        self.long_refused = self.engine.long_refused
        self.long_alts = self.engine.long_alts
        self.defers = self.engine.defers
        self.firm_cycles = self.engine.firm_cycles
        return frames

    def idle_at(self, cycle):
        """The receiver's idle_o in ``cycle`` (spec 4.5): HUNT, BREAK_WAIT or
        LINE_WAIT, but not an 8x HUNT cycle with a start straight to DATA."""
        return self.engine.idle_at(cycle)


class UartRxModel:
    """ot_uart_rx alone: tick_i, line_i (filtered), sync_i, cfg_i and hit_i
    given per cycle as lists and schedules; line_i given, or the glitch
    filter's output with the receiver's sets (filt_set_o) fed back."""

    def __init__(self, oversample=16):
        self.oversample = oversample
        self.dropped = []
        self.engine = None

    def run(self, ticks, line_transitions, sync_transitions, cfg_schedule, end_cycle,
            ts_of=lambda c: c, hit_at=lambda c: 0, ts_clear_cycles=(), arm_cycles=(),
            adopt_cycles=(), capture_at=None, low_long=None, phase=None):
        """cfg_schedule: [(cycle, clamped ChCfg)] for cfg_i from that cycle on;
        its first entry should be at cycle -1 or 0. ts_clear_cycles: every
        cycle with ts_clear_i high; arm_cycles: arm_start cycles, each
        expanded to its three-cycle window (see RxModel.run). Dropped frames
        go to ``self.dropped``; the frame register's discard is FrameRegister's.
        adopt_cycles: cycles with adopt_i high (no start in them; at
        OVERSAMPLE 8 a start there is deferred, and adopt_i is ignored in a
        cycle with a start straight to DATA, ``firm_cycles``, where idle_o
        is 0: idle_at);
        capture_at(cycle): capture_i (None: 0). line_transitions None: line_i
        is ot_glitch_filter's output for sync_i and tick_i (spec 4.2) with
        set_i the receiver's filt_set_o, as in the channel; a list: line_i
        as given (the sets are still the receiver's output). After the run
        ``line_transitions`` holds the line the receiver saw and
        ``set_cycles`` (also ``stop_sets``) the cycles with filt_set_o high.

        low_long_i (OVERSAMPLE 8, the long start of spec 4.3): ``low_long``
        its (cycle, level) transitions (0 before the first); or, with
        ``low_long`` None and ``phase`` given (the tick generator's
        accumulator per cycle, a sequence or a function of the cycle, as
        tick_gen_trace gives), the low-run measure of spec 4.6 on sync_i,
        tick_i and that phase, as in the channel (low_run_transitions);
        with neither, low_long_i is 0 in every cycle (no long start comes).
        ``low_long_transitions`` holds
        the one used. ``long_arms``, ``long_starts`` and ``long_refused``
        hold the ticks arming long_start, the long starts (cycle placing
        it, lbase, state entered) and the cycles refusing one;
        ``long_alts`` the long starts with the start edge in reserve and
        how each ended (_RxEngine.long_alts); ``defers`` the deferred
        starts (_RxEngine.defers)."""
        self.ts_clear = sorted(set(ts_clear_cycles) | set(ts_clear_window(arm_cycles)))
        self.engine = _RxEngine(self.oversample, ACC_W, ts_of)
        schedule = sorted(cfg_schedule, key=lambda item: item[0])
        if low_long is None and phase is not None:
            low_long = low_run_transitions(sync_transitions, ticks, phase, end_cycle)
        self.low_long_transitions = None if low_long is None else normalize(low_long, 0)
        frames = self.engine.run(end_cycle, ticks=sorted(ticks),
                                 line=None if line_transitions is None
                                 else Levels(line_transitions),
                                 sync=Levels(sync_transitions),
                                 cfg_schedule=schedule, hit_at=hit_at,
                                 ts_clear=self.ts_clear, adopt_at=adopt_cycles,
                                 capture_at=capture_at,
                                 low_long=None if low_long is None else Levels(low_long, 0))
        self.long_arms = self.engine.long_arms
        self.long_starts = self.engine.long_starts
        self.long_refused = self.engine.long_refused
        self.long_alts = self.engine.long_alts
        self.defers = self.engine.defers
        self.firm_cycles = self.engine.firm_cycles
        self.false_starts = self.engine.false_starts
        self.starts = self.engine.starts
        self.shifts = self.engine.shifts
        self.stop_ref_ticks = self.engine.stop_ref_ticks
        self.late_fixes = self.engine.late_fixes
        self.late_stops = self.engine.late_stops
        self.dropped = self.engine.dropped
        self.line_transitions = self.engine.line_transitions
        self.set_cycles = self.engine.set_cycles
        self.stop_sets = self.engine.stop_sets
        self.stop_high_line_low = self.engine.stop_high_line_low
        return frames

    def idle_at(self, cycle, line_levels=None):
        """idle_o (spec 4.5, 12): HUNT, BREAK_WAIT or LINE_WAIT, but not an
        8x HUNT cycle with a start straight to DATA (``firm_cycles``: a
        deferred start's re-qualification tick, a long start to DATA)."""
        return self.engine.idle_at(cycle)


def inflight_cycles(frames, register, dropped=()):
    """Cycles with inflight_o high (spec 4.5, 7.3, 12), as (set of cycles,
    strobe cycles of captured frames still in flight at the end of the
    run): a frame with ``capt`` from the cycle after its strobe (in STOP2, then in the frame register)
    through the cycle in which the packer takes it, or the ts_clear cycle
    that discards it from the register. ``register``: the FrameRegister
    stepped over the run. A frame dropped in STOP2 after a captured strobe
    is in flight until the ts_clear cycle that dropped it (the receiver
    forgets its capture bit there: it will never reach the packer)."""
    release = {}
    for cycle, frame in register.taken + register.discarded:
        release[id(frame)] = cycle
    out = set()
    for frame in frames:
        if frame.capt and frame.strobe_cycle >= 0 and id(frame) in release:
            out.update(range(frame.strobe_cycle + 1, release[id(frame)] + 1))
        elif frame.capt and frame.strobe_cycle >= 0:
            out.add(("open", frame.strobe_cycle))
    for frame in dropped:
        if frame.capt and frame.strobe_cycle >= 0 and frame.drop_cycle > frame.strobe_cycle:
            out.update(range(frame.strobe_cycle + 1, frame.drop_cycle + 1))
    opened = [item[1] for item in out if isinstance(item, tuple)]
    out = {c for c in out if not isinstance(c, tuple)}
    return out, opened


# ------------------------------------------------------------------ self-check
def _brute_channel(transitions, pending, end_cycle, oversample, ts_of, acc_w=ACC_W,
                   trace=None, ts_clear=(), ready=lambda c: 1, capture=lambda c: 0,
                   fire=lambda c: 1):
    """Plain per-clock simulation of one channel, every flop every cycle, used
    only to check the event-stepped model on short streams. ``trace``, if a
    dict, receives the receiver state of every cycle and the cycles in which
    LINE_WAIT loaded the edge register or held off a pending adoption, the
    edge-load cycles, the edge loads made in START, the false starts, the
    cycles in which edge_lock released through high_early, and the frame
    register: frame_valid per cycle and the (cycle, frame) taken and
    discarded. ts_clear: every cycle with ts_clear_i high; ready(c):
    frame_ready_i in cycle c. Returns the completed frames, the adoptions
    and the dropped frames."""
    from model.ot_types import ChCfg
    meta_of = {}
    for cycle, level in normalize(transitions):
        meta_of[cycle] = level
    half = oversample // 2
    # estale: the edge register's value predates a clear; fstale: the frame in
    # flight is dropped; dd: the data_done flop (the cycle after the last bit).
    # The filter: cnt, line (line_q), fw (flip_wait), pre (pre[0], pre[1]);
    # its prev is sync_prev. The 8x vote: hist, phist, age and enew, nage
    # (next_age), nwait (next_wait), nnew (next_new), the start edge's place
    # einf (edge_in_frame) and eats (edge_at_stop), srec (the last tick was
    # the stop reference tick S), spast (S has come since the HUNT->START
    # cycle), sgap (stop_gap) and shift (bound - est of the frame); nhist
    # (nhist[0], nhist[1]) the clock samples after hist[0] and hist[1],
    # with tick_q the tick of the previous cycle. The 8x low-run measure
    # (spec 4.6): lprev (sync one cycle earlier), lacc (the phase in the
    # run's first cycle), lticks (ticks since, saturating at 3); the long
    # start (spec 4.3): lseen (long_seen), lstart (long_start), gearly
    # (gap_early), lalt (long_alt: the start edge kept in reserve); defer,
    # the 8x deferred start (spec 4.3, HUNT).
    regs = dict(meta=1, sync=1, sync_prev=1, acc=0, tick=0, cnt=3, line=1, fw=0, pre=(1, 1),
                hist=(1, 1, 1, 1), phist=(1, 1, 1, 1), nhist=(1, 1), tick_q=0,
                age=15, enew=0, nage=15, nwait=0, nnew=0,
                einf=0, eats=0, srec=0, sgap=0, spast=0, shift=0,
                lprev=1, lacc=0, lticks=0, lseen=0, lstart=0, gearly=0, lalt=0, defer=0,
                fix=None, sdue=None,
                state=HUNT, tcnt=0, bit=0, data=0, par=0, idle=0, edge=0,
                estale=0, fstale=0, dd=0, ecyc=-1, fv=0, freg=None,
                high=HIGH_TICKS_MAX, early=1, lock=0, tick_lock=0)
    clears = set(ts_clear)
    valid_trace, taken, discarded, start_loads, false_starts = [], [], [], [], []
    # (HUNT->START cycle, lead), the ticks that reset the 8x age and those
    # that take a next edge, the last stop sample ticks, the stop reference
    # ticks S and (HUNT->START cycle, shift)
    starts, age_resets, next_resets, last_stop_ticks = [], [], [], []
    stop_ref_ticks, shifts = [], []
    # The 8x low-run measure per cycle, the phase per cycle, the ticks that
    # arm long_start, the long starts (cycle, base, state entered) and the
    # cycles that refuse one.
    long_trace, phase_seen, long_arms, long_starts, long_refused = [], [], [], [], []
    # The long starts with the start edge in reserve (as _RxEngine.long_alts).
    long_alts = []
    # The 8x deferred starts (as _RxEngine.defers) and the HUNT cycles with
    # a start straight to DATA (idle_o 0).
    defers, firm_cycles = [], []
    active = ChCfg()
    last_adopt = -1
    frames, adopts, frame, dropped, edge_loads = [], [], None, [], []
    meta_level = 1
    states, line_wait_edges, line_wait_pending, line_wait_pulses = [], [], [], []
    line_wait_held = []     # falling edges in LINE_WAIT that edge_lock kept out
    # Releases of edge_lock on the third tick sample of a high run that began
    # before its first (high_early); the high_ticks == 3 term would come a
    # cycle later.
    early_releases = []
    # Edge loads that a lock judged by high runs alone would have kept out:
    # (cycle, enable), let in by the disabled cycles before them.
    unlocked_loads = []
    # Completions with the last stop sample 1 on a low filtered line: the
    # 8x set cycles (filt_set_o).
    stop_high_line_low = []
    # 8x sample ticks whose vote kept a run of three votes (not the newest)
    # with the other level on the clock before it and its own on the clock
    # after it: (cycle, state).
    kept_by_after = []
    # 8x stop samples settled by the next clock sample: (decision cycle,
    # 1 or 2, value at the tick, settled value).
    late_stops = []
    # Per cycle: the tick and the synchronized line; and the ticks with a
    # low sample right after three high ones that reset no age (no start
    # edge loaded since the last reset: a high run the edge lock kept).
    ticks_seen, sync_seen, line_seen, kept_runs = [], [], [], []
    for cycle in range(end_cycle):
        # edge `cycle`: every flop takes its next value from cycle-1
        if cycle in meta_of:
            meta_level = meta_of[cycle]
        # regs hold cycle-1 values of the synchronizer and cycle values of the
        # rest (applied at the end of the previous iteration): shift the chain
        regs["sync_prev"], regs["sync"], regs["meta"] = regs["sync"], regs["meta"], meta_level
        cfg = active
        tick = regs["tick"]
        line = regs["sync"] if regs["fw"] else regs["line"]
        # the sample value: the filtered line at 16x, the 8x vote of sync
        # and the four tick samples before it
        newest = False
        if oversample == 8:
            hist, phist = regs["hist"], regs["phist"]
            # n0: the clock sample after hist[0]
            n0 = regs["sync"] if regs["tick_q"] else regs["nhist"][0]
            after = (regs["nhist"][1], n0)
            votes = (hist[3], hist[2], hist[1], hist[0], regs["sync"])
            bv = int(sum(votes) >= 3)
            carried = sum(1 for vote in votes if vote == bv)
            sampled = tick and (
                (regs["state"] == START and regs["tcnt"] == half - 1)
                or (regs["state"] in (DATA, PARITY, STOP1, STOP2)
                    and regs["tcnt"] == oversample - 1))
            for first in range(3):
                if carried == 3 and votes[first:first + 3] == (bv,) * 3 \
                        and (phist[3], phist[2], phist[1])[first] != bv:
                    if first == 2:
                        newest = True       # decided by the next cycle's sync
                    elif after[first] != bv:
                        bv ^= 1
                    elif sampled:
                        kept_by_after.append((cycle, regs["state"]))
                    break
        else:
            bv = line
        # The newest run of the last sample tick takes this cycle's sync,
        # visible in this cycle already.
        late_false_start = False
        if regs["fix"] is not None:
            if regs["fix"][0] == "data":
                bit = regs["fix"][1]
                regs["data"] = (regs["data"] & ~(1 << bit)) | (regs["sync"] << bit)
                if frame is not None and bit == active.data_bits - 1:
                    frame.data = regs["data"]
            elif regs["fix"][0] == "parity":
                regs["par"] = regs["sync"]
            else:
                late_false_start = regs["sync"] == 1
        state = regs["state"]
        states.append(state)
        ticks_seen.append(tick)
        sync_seen.append(regs["sync"])
        line_seen.append(line)
        phase_seen.append(regs["acc"])
        # The low-run measure (spec 4.6), combinational: in a cycle that
        # continues a low run, K the ticks after its first cycle (this one's
        # included, saturating at 3), long at three, or at two with the
        # phase back at the run's first cycle's
        low_long = 0
        if oversample == 8 and not regs["sync"] and not regs["lprev"]:
            run_k = min(regs["lticks"] + tick, 3)
            low_long = int(run_k == 3 or (run_k == 2 and regs["acc"] >= regs["lacc"]))
        long_trace.append(low_long)
        # The edge the samples follow (base) and the one they stay at most two
        # ticks after (bound), by the start edge's place against S (8x), the
        # ages capped at 7 (follow, limit); the long start follows the next
        # edge, next_age as it is (lbase), and is bound to it.
        def follow_of(age, nage):
            if regs["einf"] and regs["sgap"]:
                return nage, nage
            if regs["einf"] or regs["eats"]:
                return max(nage, age - 2), age
            return age, age
        follow, limit = follow_of(min(regs["age"], 7), min(regs["nage"], 7))
        lbase = regs["nage"]
        # A start straight to DATA in HUNT (8x): a deferred start on its
        # re-qualification tick, or a long start past its re-qualification
        # with that tick's sample low; no idle point.
        requal_tick = bool(tick) and regs["tcnt"] == half - 1
        firm = oversample == 8 and state == HUNT and bool(cfg.enable) and (
            (regs["defer"] and requal_tick)
            or (not regs["defer"] and line and regs["lstart"] and 6 <= lbase <= 7
                and not (lbase == 6 and regs["hist"][0])))
        if firm:
            firm_cycles.append(cycle)
        # Adoption (spec 2.3), decided from this cycle's flops: a pending copy
        # at an idle point, or one whose clamped settings equal the active ones.
        pend_index = max([i for i, (c, _) in enumerate(pending) if c <= cycle], default=-1)
        flag = pend_index >= 0 and pending[pend_index][0] > last_adopt
        candidate = clamp_ch_cfg(pending[pend_index][1], acc_w) if flag else None
        idle_now = state in (HUNT, BREAK_WAIT, LINE_WAIT) and not firm
        adopt_now = flag and (idle_now or candidate == active)
        adopt_change = adopt_now and candidate != active
        clear = cycle in clears
        # Outputs of a stale frame are gated in the clear cycle itself too.
        gate = regs["fstale"] or clear
        nxt = dict(regs)
        nxt["fstale"] = int(gate)
        nxt["fix"] = None
        nxt["sdue"] = None
        nxt["dd"] = 0
        # Frame register (spec 4.5, 4.4): a completion loads it; else a
        # handshake or a ts_clear cycle empties it.
        ready_now = ready(cycle)
        valid_trace.append(regs["fv"])
        if regs["fv"] and ready_now:
            taken.append((cycle, regs["freg"]))
        elif regs["fv"] and clear:
            discarded.append((cycle, regs["freg"]))
        if regs["fv"] and (ready_now or clear):
            nxt["fv"], nxt["freg"] = 0, None
        if regs["dd"] and not gate:
            frame.data_done_cycle = cycle
        # The stop decisions: at the tick at 16x, in the cycle after it at 8x.
        def complete(stop_sample):
            """The frame completes in this cycle; the next state after a
            last stop sample ``stop_sample``."""
            frame.line_done_cycle = cycle
            frame.good = int(not (frame.parity_err or frame.framing_err or frame.brk))
            if gate:
                dropped.append(frame)
            else:
                frame.done_cycle = cycle
                frames.append(frame)
                assert not regs["fv"] or ready_now, "frame register overwritten"
                nxt["fv"], nxt["freg"] = 1, frame
            if oversample == 8 and stop_sample and not line:
                # the vote read the stop bit high before the filter passed
                # it: set the filter, clear the edge lock
                stop_high_line_low.append(cycle)
            return HUNT if stop_sample else LINE_WAIT

        def strobe(stop_sample):
            """The stop strobe: classification, hit, trigger, capt; the next state."""
            _RxEngine._classify(frame, cfg, regs["data"], regs["par"], stop_sample)
            if not gate:
                frame.strobe_cycle = cycle
                frame.hit = int(bool(cfg.trig_parity_en and frame.parity_err)
                                or bool(cfg.trig_framing_en and frame.stop1_err)
                                or bool(cfg.trig_break_en and frame.brk))
                frame.trigger = frame.hit & int(bool(fire(cycle)))
                frame.capt = int(bool(capture(cycle)))
            if frame.brk:
                complete(0)
                return BREAK_WAIT
            if cfg.two_stop:
                return STOP2
            return complete(stop_sample)

        def second(stop_sample):
            """The second stop decision; the next state."""
            frame.framing_err |= int(not stop_sample)
            return complete(stop_sample)

        stop_due = regs["sdue"]
        # started: a frame leaves HUNT in this cycle; placed: a start is
        # placed in it (its start cycle, or the adoption cycle deferring it)
        started = placed = False
        if late_false_start:
            # the start's newest run ended on its tick: a false start here
            nxt.update(state=HUNT, idle=0)
            false_starts.append(cycle)
        elif stop_due is not None:
            # 8x: the cycle after a stop sample tick decides that sample
            which, kept, late = stop_due
            stop_sample = regs["sync"] if late else kept
            if late:
                late_stops.append((cycle, which, kept, regs["sync"]))
            if which == 1:
                nxt["state"] = strobe(stop_sample)
                nxt["tcnt"] = int(bool(tick) and nxt["state"] == STOP2)
            else:
                nxt.update(state=second(stop_sample), tcnt=0)
        elif state == HUNT:
            if tick and line:
                nxt["idle"] = min(regs["idle"] + 1, IDLE_TICKS_MAX)
            kind = None
            if regs["defer"]:
                # 8x deferred start: a tick counts as in START, the
                # re-qualification tick is taken here, any other cycle
                # without a change starts the frame to START
                nxt["tcnt"] = regs["tcnt"]
                counted = 0 if regs["tcnt"] == oversample - 1 else regs["tcnt"] + 1
                if not cfg.enable:
                    nxt.update(defer=0, tcnt=0)
                    defers[-1].update(end=cycle, how="disabled")
                    frame = None
                    if not line:
                        nxt["state"] = LINE_WAIT
                elif requal_tick and not newest and bv and not regs["lalt"]:
                    nxt.update(defer=0, tcnt=0, idle=0)
                    false_starts.append(cycle)
                    defers[-1].update(end=cycle, how="false_start")
                    frame = None
                elif requal_tick:
                    # with the start edge in reserve a 1 read at the tick
                    # goes on placed for that edge: tick B + 6 is A + 11
                    turned = regs["lalt"] and not newest and bv
                    nxt.update(state=DATA, tcnt=5 if turned else 0, bit=0)
                    if newest:
                        nxt["fix"] = ("start",)
                elif adopt_change:
                    if tick:
                        nxt["tcnt"] = counted
                        defers[-1]["held_ticks"] += 1
                else:
                    nxt["state"] = START
                    if tick:
                        nxt["tcnt"] = counted
                        defers[-1]["start_tick"] = True
                if nxt["state"] in (START, DATA):
                    started = True
                    nxt.update(defer=0, idle=0, data=0)
                    defers[-1].update(end=cycle, how=STATE_NAMES[nxt["state"]])
                    frame.start_cycle, frame.cfg = cycle, cfg
            else:
                nxt["tcnt"] = 0
                if not cfg.enable and not line:
                    nxt["state"] = LINE_WAIT
                elif cfg.enable and not line and (oversample == 8 or not adopt_change):
                    kind = "flip"
                elif oversample == 8 and cfg.enable and regs["lstart"]:
                    # on a high filtered line: a long start, placed for the
                    # next edge (next_age as it is), which lies at most seven
                    # ticks back; at 6 only with the arming tick's sample
                    # (that of tick Y + 6) low; at 7 that sample lies in the
                    # long run
                    if lbase > 7:
                        pass
                    elif lbase != 6 or not regs["hist"][0]:
                        kind = "long"
                    else:
                        long_refused.append(cycle)
            if kind is not None:
                # at 8x an adoption that changes the settings defers the
                # start: placed here, started later
                deferred = adopt_change
                placed = True
                frame = RxFrame(start_cycle=-1 if deferred else cycle, place_cycle=cycle,
                                ts=regs["edge"], edge_cycle=regs["ecyc"], cfg=cfg)
                gap_now = int(cfg.idle_gap != 0 and regs["idle"] >= cfg.idle_gap * oversample)
                # at 8x a start more than two ticks after its edge's first
                # tick takes the condition where a clean flip would come
                frame.gap = regs["gearly"] if oversample == 8 and regs["age"] > 2 else gap_now
                nxt.update(fstale=int(regs["estale"] or clear))
                if deferred:
                    nxt["defer"] = 1
                    defers.append(dict(place=cycle, end=-1, how=None, held_ticks=0,
                                       start_tick=False))
                else:
                    started = True
                    nxt.update(idle=0, data=0, state=START)
                if oversample == 8:
                    # a start on the flip: at most four ticks before it unless
                    # that passes the bound by more than two; a long start:
                    # for the followed edge itself
                    if kind == "long":
                        follow = limit = lbase
                        if lbase == 2 and regs["age"] == 7:
                            # B or A five ticks before it: placed for B, A
                            # kept in reserve
                            nxt["lalt"] = 1
                            long_alts.append([cycle, -1, None])
                    placed_age = follow if kind == "long" else min(follow, max(4, limit - 2))
                    lead = placed_age - 2
                    if kind == "long" and placed_age >= 6:
                        # tick Y + 6 has passed: DATA, its ticks since counted
                        assert not deferred, f"8x long start to DATA deferred in {cycle}"
                        nxt.update(state=DATA, tcnt=placed_age - 6, bit=0)
                    else:
                        assert LEAD_MIN <= lead <= LEAD_MAX, f"8x lead {lead} in cycle {cycle}"
                        # tcnt = 8 + lead for a negative lead
                        nxt["tcnt"] = oversample + lead if lead < 0 else lead
                    starts.append((cycle, lead))
                    if kind == "long":
                        long_starts.append((cycle, follow,
                                            DATA if placed_age >= 6 else START))
                    # the ticks the samples lie after the bound edge (limit);
                    # the frame's S is not yet come
                    nxt["shift"], nxt["spast"] = limit - placed_age, 0
                    assert 0 <= nxt["shift"] <= 2, f"8x shift {nxt['shift']} in cycle {cycle}"
                    shifts.append((cycle, nxt["shift"]))
                else:
                    starts.append((cycle, 0))
        elif state == LINE_WAIT:
            nxt["tcnt"] = 0
            if line:
                nxt["state"] = HUNT
        elif tick:
            tcnt = regs["tcnt"]
            if state == START:
                if tcnt == half - 1:
                    if newest:
                        nxt.update(state=DATA, tcnt=0, bit=0, fix=("start",))
                    elif not bv:
                        nxt.update(state=DATA, tcnt=0, bit=0)
                    elif regs["lalt"]:
                        # the start edge in reserve: placed for it, tick B + 6
                        # is A + 11
                        nxt.update(state=DATA, tcnt=5, bit=0)
                    else:
                        nxt.update(state=HUNT, idle=0)
                        false_starts.append(cycle)
                else:
                    # from OS-1 on to 0 (a negative 8x lead)
                    nxt["tcnt"] = 0 if tcnt == oversample - 1 else tcnt + 1
            elif state == BREAK_WAIT:
                if not line:
                    nxt["tcnt"] = 0
                elif tcnt == oversample - 1:
                    nxt.update(state=HUNT, tcnt=0)
                else:
                    nxt["tcnt"] = tcnt + 1
            elif tcnt != oversample - 1:
                nxt["tcnt"] = tcnt + 1
            elif state == DATA:
                nxt["data"] = regs["data"] | (bv << regs["bit"])
                if newest:
                    nxt["fix"] = ("data", regs["bit"])
                nxt["bit"] = regs["bit"] + 1
                nxt["tcnt"] = 0
                if regs["bit"] + 1 == cfg.data_bits:
                    nxt["dd"] = 1
                    frame.data = nxt["data"]
                    nxt["state"] = STOP1 if cfg.parity == PAR_NONE else PARITY
            elif state == PARITY:
                nxt.update(par=bv, tcnt=0, state=STOP1)
                if newest:
                    nxt["fix"] = ("parity",)
            elif state == STOP1:
                frame.stop_tick_cycle = cycle
                nxt["tcnt"] = 0
                if oversample == 8:
                    nxt["sdue"] = (1, bv, newest)
                else:
                    nxt["state"] = strobe(bv)
            elif state == STOP2:
                nxt["tcnt"] = 0
                if oversample == 8:
                    nxt["sdue"] = (2, bv, newest)
                else:
                    nxt["state"] = second(bv)
        # long_alt clears on its re-qualification tick (in START, or in HUNT
        # for a deferral) and in a cycle that leaves neither START nor a
        # deferral pending
        if regs["lalt"]:
            if tick and regs["tcnt"] == half - 1 and (
                    state == START or (state == HUNT and regs["defer"] and cfg.enable)):
                nxt["lalt"] = 0
                long_alts[-1][1:] = [cycle, "newest" if newest else "A" if bv else "B"]
            elif nxt["state"] != START and not nxt["defer"]:
                nxt["lalt"] = 0
                long_alts[-1][1:] = [cycle, "dropped"]
        # filt_set_o: this cycle completes a frame on a low filtered line
        # with its last stop sample 1 (8x)
        filt_set = bool(stop_high_line_low) and stop_high_line_low[-1] == cycle
        # 8x start estimate (spec 4.3): a tick resets the age on the first
        # tick at or after the start edge the edge register takes (loaded in
        # this cycle, or loaded before with enew still set), whatever it
        # samples. A set cycle loads on a falling edge whatever the lock.
        load_now = regs["sync"] == 0 and regs["sync_prev"] == 1 and (
            not regs["lock"] or filt_set)
        raw_edge = load_now or regs["enew"]
        if tick and oversample == 8 and not raw_edge and regs["sync"] == 0 \
                and regs["hist"][:3] == (1, 1, 1):
            kept_runs.append(cycle)
        if tick and raw_edge:
            nxt["enew"] = 0
            age_resets.append(cycle)
        elif load_now:
            nxt["enew"] = 1
        # The next edge: a falling edge while the lock holds the edge
        # register, on a high filtered line; only the first one after each
        # load counts (nwait), on its first tick, whatever it samples.
        locked_fall = regs["sync"] == 0 and regs["sync_prev"] == 1 and regs["lock"] and line
        takes_next = tick and regs["nwait"] and (locked_fall or regs["nnew"])
        if takes_next:
            next_resets.append(cycle)
        if load_now:
            nxt["nwait"], nxt["nnew"] = 1, 0
        elif takes_next:
            nxt["nwait"], nxt["nnew"] = 0, 0
        elif locked_fall and regs["nwait"]:
            nxt["nnew"] = 1
        # The stop sample tick of the frame's last stop bit, and S, its stop
        # reference tick: the tick of that bit with tcnt == 7 - shift (8x).
        last_bit = state == STOP2 or (state == STOP1 and not cfg.two_stop)
        if tick and regs["tcnt"] == oversample - 1 and last_bit:
            last_stop_ticks.append(cycle)
        at_s = oversample == 8 and bool(tick) and last_bit \
            and regs["tcnt"] == oversample - 1 - regs["shift"]
        if at_s:
            stop_ref_ticks.append(cycle)
            nxt["spast"] = 1
        if tick and raw_edge:
            # on S or the tick after it; before S: in the frame, S not yet come
            nxt["eats"] = int(at_s or bool(regs["srec"]))
            nxt["einf"] = int(not nxt["eats"] and not regs["spast"]
                              and state in (DATA, PARITY, STOP1, STOP2))
        elif load_now:
            nxt["eats"] = nxt["einf"] = 0
        if oversample == 8:
            # The low-run measure's flops: the phase on a run's first cycle,
            # its ticks since in every later cycle of it.
            if not regs["sync"] and regs["lprev"]:
                nxt["lacc"], nxt["lticks"] = regs["acc"], 0
            elif not regs["sync"]:
                nxt["lticks"] = min(regs["lticks"] + tick, 3)
            nxt["lprev"] = regs["sync"]
            # gap_early (spec 4.3, "Idle gap") in every cycle after a tick
            # that made age 2, whatever the state. The long start's flops
            # (spec 4.3): long_start 1 in the cycle after a tick in HUNT
            # with enable and no defer after a long run (long now, or
            # long_seen), with edge_lock set, in a cycle that starts and
            # places nothing, else 0; long_seen from long off ticks.
            if regs["tick_q"] and regs["age"] == 2:
                nxt["gearly"] = int(cfg.idle_gap != 0
                                    and regs["idle"] >= cfg.idle_gap * oversample)
            nxt["lstart"] = int(bool(tick) and state == HUNT and bool(cfg.enable)
                                and not regs["defer"] and not started and not placed
                                and bool(low_long or regs["lseen"]) and bool(regs["lock"]))
            if nxt["lstart"]:
                long_arms.append(cycle)
            nxt["lseen"] = int(not tick and bool(regs["lseen"] or low_long))
        total = regs["acc"] + cfg.baud_inc
        nxt["acc"] = total % (1 << acc_w)
        nxt["tick"] = total >> acc_w
        cnt, line_q = regs["cnt"], regs["line"]
        if filt_set:
            # the set: saturated high, no waiting flip, before the tick
            cnt, line_q = 3, 1
            nxt["fw"] = 0
        elif regs["fw"]:
            nxt["fw"] = 0
            if regs["sync"] != line_q:
                line_q = regs["sync"]
                cnt = 3 if line_q else 0
        if tick:
            toward = 1 - line_q
            cnt_next = min(cnt + 1, 3) if regs["sync"] else max(cnt - 1, 0)
            if cnt_next == 3 * toward and regs["pre"][1] == toward:
                line_q, cnt = toward, cnt_next
            elif cnt_next == 3 * toward:
                cnt = 2 if toward else 1
                nxt["fw"] = 1
            else:
                cnt = cnt_next
            nxt["pre"] = (regs["sync_prev"], regs["pre"][0])
            if oversample == 8:
                hist = regs["hist"]
                nxt["age"] = 0 if raw_edge else min(regs["age"] + 1, 15)
                nxt["nage"] = 0 if raw_edge or takes_next else min(regs["nage"] + 1, 15)
                nxt["srec"] = int(at_s)
                if at_s:
                    nxt["sgap"] = regs["sync"]
                elif regs["srec"]:
                    nxt["sgap"] = regs["sgap"] | regs["sync"]
                nxt["hist"] = (regs["sync"],) + hist[:3]
                nxt["phist"] = (regs["sync_prev"],) + regs["phist"][:3]
        if oversample == 8:
            # nhist[0] <= sync in a cycle after a tick; nhist[1] <= n0 on a tick
            n0 = regs["sync"] if regs["tick_q"] else regs["nhist"][0]
            nxt["nhist"] = (regs["sync"] if regs["tick_q"] else regs["nhist"][0],
                            n0 if tick else regs["nhist"][1])
        nxt["tick_q"] = tick
        nxt["cnt"], nxt["line"] = cnt, line_q
        # Start edge (spec 4.4): high counts tick samples of the high run of
        # sync, early tells that run began before its first tick sample, lock
        # holds off loads from a load until that run passes, and is 0 after
        # every cycle of a disabled channel. tick_lock is the lock judged by
        # high runs alone, for the self-check's count of the loads that only
        # the disabled cycles let in.
        fall = regs["sync"] == 0 and regs["sync_prev"] == 1
        run_passed = regs["sync"] and (
            regs["high"] == HIGH_TICKS_MAX
            or (tick and regs["high"] == HIGH_TICKS_MAX - 1 and regs["early"]))
        if not regs["sync"]:
            nxt["high"] = 0
        elif tick:
            nxt["high"] = min(regs["high"] + 1, HIGH_TICKS_MAX)
        if tick and regs["sync"] and regs["high"] == 0:
            nxt["early"] = regs["sync_prev"]
        if run_passed:
            nxt["lock"] = 0
            if regs["lock"] and regs["high"] != HIGH_TICKS_MAX:
                early_releases.append(cycle)
        if filt_set:
            nxt["lock"] = 0
        loads = fall and (not regs["lock"] or filt_set)
        if loads:
            nxt["lock"] = 1
        if not cfg.enable:
            nxt["lock"] = 0
        if fall and (not regs["tick_lock"] or filt_set):
            nxt["tick_lock"] = 1
        elif run_passed or filt_set:
            nxt["tick_lock"] = 0
        if loads and regs["tick_lock"] and not filt_set:
            unlocked_loads.append((cycle, int(bool(cfg.enable))))
        if loads:
            nxt["edge"] = ts_of(cycle) % (1 << TS_W)
            nxt["estale"] = int(clear)
            nxt["ecyc"] = cycle
            edge_loads.append(cycle)
            if state == START:
                start_loads.append(cycle)
            if state == LINE_WAIT:
                line_wait_edges.append(cycle)
        else:
            nxt["estale"] = int(regs["estale"] or clear)
            if fall and state == LINE_WAIT:
                line_wait_held.append(cycle)
        if state == LINE_WAIT and regs["sync"] == 1 and regs["sync_prev"] == 0:
            line_wait_pulses.append(cycle)

        if flag and state == LINE_WAIT:
            line_wait_pending.append(cycle)
        if adopt_now:
            active = candidate
            last_adopt = cycle
            adopts.append(cycle)
        # keep the synchronizer values of this cycle; the rest advance
        for key in ("acc", "tick", "cnt", "line", "fw", "pre", "hist", "phist", "nhist", "tick_q",
                    "age", "enew",
                    "nage", "nwait", "nnew", "einf", "eats", "srec", "sgap", "spast", "shift",
                    "lprev", "lacc", "lticks", "lseen", "lstart", "gearly", "lalt", "defer",
                    "fix", "sdue",
                    "state",
                    "tcnt", "bit", "data",
                    "par",
                    "idle", "edge", "estale", "fstale", "dd", "ecyc", "fv", "freg",
                    "high", "early", "lock", "tick_lock"):
            regs[key] = nxt[key]
    if trace is not None:
        trace.update(states=states, line_wait_edges=line_wait_edges,
                     line_wait_held=line_wait_held, early_releases=early_releases,
                     line_wait_pending=line_wait_pending, line_wait_pulses=line_wait_pulses,
                     edge_loads=edge_loads, start_loads=start_loads, false_starts=false_starts,
                     starts=starts, age_resets=age_resets, next_resets=next_resets,
                     last_stop_ticks=last_stop_ticks, stop_ref_ticks=stop_ref_ticks,
                     shifts=shifts,
                     ticks=ticks_seen, sync=sync_seen, line=line_seen,
                     kept_runs=kept_runs, stop_high_line_low=stop_high_line_low,
                     set_cycles=stop_high_line_low, kept_by_after=kept_by_after,
                     late_stops=late_stops,
                     unlocked_loads=unlocked_loads,
                     long=long_trace, phase=phase_seen, long_arms=long_arms,
                     long_starts=long_starts, long_refused=long_refused,
                     long_alts=[tuple(item) for item in long_alts], defers=defers,
                     firm_cycles=firm_cycles,
                     valid=valid_trace, taken=taken, discarded=discarded)
    return frames, adopts, dropped


FIELDS_CMP = ("start_cycle", "place_cycle", "data_done_cycle", "stop_tick_cycle", "strobe_cycle",
              "done_cycle", "ts", "edge_cycle", "line_done_cycle", "data", "parity_err",
              "framing_err", "stop1_err", "brk", "gap", "good", "trigger", "hit", "capt")


def _compare(trial, model, pend, transitions, end, oversample, ts_of, ts_clear=(),
             ready=lambda c: 1, arm_cycles=(), capture=None, fire=None):
    """Runs both implementations; frames (completed and dropped), adoptions,
    the receiver state and frame_valid in every cycle, and the frames taken
    from and discarded in the frame register must agree. ts_clear and
    arm_cycles as for RxModel.run. At 8x the event model also runs with S
    the last stop sample tick whatever the shift and with S from the base
    edge (_shift_zero_check).
    Returns the per-clock trace (with the FrameRegister under "register")
    and the completed frames."""
    got = model.run(transitions, end, ts_of, ts_clear_cycles=ts_clear, arm_cycles=arm_cycles,
                    capture_at=capture, fire_at=fire)
    if model.oversample == 8:
        _shift_zero_check(trial, model, transitions, end, ts_of, ts_clear, arm_cycles,
                          capture, fire)
    trace = {}
    want, adopts, want_dropped = _brute_channel(
        transitions, sorted(pend, key=lambda p: p[0]), end, oversample, ts_of,
        acc_w=model.acc_w, trace=trace, ts_clear=model.ts_clear, ready=ready,
        capture=capture or (lambda c: 0), fire=fire or (lambda c: 1))
    register = FrameRegister(model.ts_clear)
    done_at = {f.done_cycle: f for f in got}
    valid = [register.step(c, ready(c), done_at.get(c))[0] for c in range(end)]
    assert valid == trace["valid"], (trial, "frame_valid differs")
    for label in ("taken", "discarded"):
        mine = [(c, f.start_cycle) for c, f in getattr(register, label)]
        ref = [(c, f.start_cycle) for c, f in trace[label]]
        assert mine == ref, (trial, label, mine, ref)
    trace["register"] = register
    assert model.adopt_cycles == adopts, (trial, model.adopt_cycles, adopts)
    assert model.engine.starts == trace["starts"], (trial, "starts or leads differ",
                                                    model.engine.starts, trace["starts"])
    assert model.engine.shifts == trace["shifts"], (trial, "shifts differ",
                                                    model.engine.shifts, trace["shifts"])
    assert model.engine.stop_ref_ticks == trace["stop_ref_ticks"], (
        trial, "stop reference ticks differ", model.engine.stop_ref_ticks,
        trace["stop_ref_ticks"])
    assert model.engine.late_stops == trace["late_stops"], (
        trial, "settled stop samples differ", model.engine.late_stops, trace["late_stops"])
    assert model.set_cycles == trace["set_cycles"], (
        trial, "set cycles (completions on a low line) differ", model.set_cycles,
        trace["set_cycles"])
    assert model.stop_high_line_low is model.set_cycles is model.stop_sets
    for label in ("long_arms", "long_starts", "long_refused", "long_alts", "defers",
                  "firm_cycles"):
        assert getattr(model, label) == trace[label], (
            trial, f"{label} differ", getattr(model, label), trace[label])
    # the filtered line the receiver saw, in every cycle
    line_levels = Levels(model.line_transitions)
    for cycle, level in enumerate(trace["line"]):
        assert line_levels.at(cycle) == level, (trial, "filtered line differs", cycle)
    for label, mine_list, ref_list in (("frames", got, want),
                                       ("dropped", model.dropped, want_dropped)):
        assert len(mine_list) == len(ref_list), (trial, label, len(mine_list), len(ref_list))
        for mine, ref in zip(mine_list, ref_list):
            for name in FIELDS_CMP:
                assert getattr(mine, name) == getattr(ref, name), (trial, label, name, mine, ref)
    changes = model.engine.state_changes
    index = 0
    for cycle, state in enumerate(trace["states"]):
        while index + 1 < len(changes) and changes[index + 1][0] <= cycle:
            index += 1
        assert changes[index][1] == state, (
            trial, cycle, STATE_NAMES[changes[index][1]], STATE_NAMES[state])
    # the long starts with the start edge in reserve, by how each ended and
    # whether a deferral took its re-qualification
    deferred = {item["place"]: item["how"] for item in model.defers}
    for place, _, how in model.long_alts:
        where = "in_deferral" if deferred.get(place) in ("DATA", "false_start") else \
            "deferred" if place in deferred else "in_start"
        _compare.alt_cover[f"{how}_{where}"] += 1
    return trace, got


_compare.alt_cover = Counter()


def _shift_zero_check(trial, model, transitions, end, ts_of, ts_clear, arm_cycles, capture,
                      fire):
    """Frames behind a frame whose S two rules put on the same tick behave
    the same under both: the 8x run ``model`` (RxModel, run) against the
    event model on the same stimulus with S the last stop sample tick
    (rule None: the same S for a frame with shift 0) and with S from the
    frame's base edge (rule "base", shift base - est: the same S for a
    frame whose Y is its Z). Each agrees with ``model`` in every start
    (cycle, lead), frame, dropped frame, false start, set cycle and
    filtered line up to the first start that differs, and that start
    follows a frame whose shift differs between the two rules. Counts, in
    _shift_zero_check.cover, the runs, the starts by shift, the runs with
    a shifted frame, the starts behind a shifted frame, the starts whose
    shift the base rule gives otherwise, and the runs that differ under
    each rule ("runs_that_differ", "runs_that_differ_base")."""
    cover = _shift_zero_check.cover
    new_frames = model.engine.frames
    shift_of = dict(model.shifts)
    cover["runs"] += 1
    for _, shift in model.shifts:
        cover[f"shift_{shift}"] += 1
    shifted = [cycle for cycle, shift in model.shifts if shift]
    cover["runs_with_shift"] += bool(shifted)
    cover["starts_behind_shift"] += sum(1 for index in range(1, len(model.starts))
                                        if shift_of[model.starts[index - 1][0]])

    def fields(frame):
        return tuple(getattr(frame, name) for name in FIELDS_CMP)

    for rule, suffix in ((None, ""), ("base", "_base")):
        old = RxModel(model.oversample, model.acc_w)
        old._stop_ref = rule
        for item in model.pending:
            old.set_cfg(*item)
        old_frames = old.run(transitions, end, ts_of, ts_clear_cycles=ts_clear,
                             arm_cycles=arm_cycles, capture_at=capture, fire_at=fire)
        old_shift_of = dict(old.shifts)
        if rule == "base":
            cover["starts_base_shift_differs"] += sum(
                1 for cycle, shift in model.shifts
                if cycle in old_shift_of and old_shift_of[cycle] != shift)
        starts_new, starts_old = model.starts, old.starts
        diverge = next((index for index, (mine, ref) in enumerate(zip(starts_new, starts_old))
                        if mine != ref), min(len(starts_new), len(starts_old)))
        if diverge == len(starts_new) == len(starts_old):
            horizon = end
        else:
            behind = starts_new[diverge - 1][0] if diverge > 0 else None
            assert diverge > 0 and shift_of[behind] != old_shift_of[behind], (
                trial, f"a start behind a frame whose S rule {rule} puts on the same tick "
                "differs", diverge, starts_new, starts_old, model.shifts, old.shifts)
            cover[f"runs_that_differ{suffix}"] += 1
            # everything before the later of the two differing starts agrees
            horizon = min(item[0] for item in (starts_new[diverge:diverge + 1]
                                               + starts_old[diverge:diverge + 1]))
        for label, mine, ref in (
                ("frames", new_frames, old_frames), ("dropped", model.dropped, old.dropped)):
            mine = [fields(f) for f in mine if f.start_cycle < horizon]
            ref = [fields(f) for f in ref if f.start_cycle < horizon]
            assert mine == ref, (trial, f"{label} differ from rule {rule} before they may",
                                 mine, ref)
        for label, mine, ref in (("false starts", model.false_starts, old.false_starts),
                                 ("set cycles", model.set_cycles, old.set_cycles),
                                 ("filtered line", model.line_transitions,
                                  old.line_transitions)):
            mine = [item for item in mine
                    if (item[0] if isinstance(item, tuple) else item) < horizon]
            ref = [item for item in ref
                   if (item[0] if isinstance(item, tuple) else item) < horizon]
            assert mine == ref, (trial, f"{label} differ from rule {rule} before they may",
                                 mine, ref)


_shift_zero_check.cover = Counter()


def _resync_stream(rng, cfg, oversample, end):
    """rx_i transitions for frames under ``cfg`` (clamped) whose stop bit is
    often low for a bit time and longer, sometimes with high pulses of under
    two ticks (removed by the filter) or of several ticks in the low stretch,
    mixed with good frames, breaks and idle time."""
    tick = (1 << ACC_W) / cfg.baud_inc
    bit = oversample * tick
    transitions, time = [], rng.randint(10, 40) * tick

    def put(level, length):
        nonlocal time
        transitions.append((int(time), level))
        time += max(length, 1)

    while time < end:
        kind = rng.choice(["ok", "stop1_low", "stop1_low", "stop2_low", "stop2_low", "break"])
        bits = [0] + [rng.getrandbits(1) for _ in range(cfg.data_bits)]
        if cfg.parity != PAR_NONE:
            bits.append(rng.getrandbits(1))
        if kind == "break":
            bits = [0] * len(bits)
        bits += [1, 1] if cfg.two_stop else [1]
        bad = {"stop1_low": len(bits) - 1 - cfg.two_stop, "stop2_low": len(bits) - 1,
               "break": len(bits) - 1 - cfg.two_stop}.get(kind)
        if bad is not None and (kind != "stop2_low" or cfg.two_stop):
            bits = bits[:bad + 1]
            bits[bad] = 0
        for level in bits[:-1]:
            put(level, bit * rng.uniform(0.97, 1.03))
        if bits[-1] == 1:
            put(1, bit * rng.uniform(0.97, 1.03))
        else:
            # The low stop bit, then more low, maybe cut by pulses.
            low = bit * rng.choice([0.75, 1.0, 1.0, 1.3, 2.0, 3.5])
            while low > 0:
                put(0, min(low, rng.uniform(2, 3) * bit))
                low -= rng.uniform(2, 3) * bit
                if low > 0 and rng.random() < 0.7:
                    width = rng.choice([1, 2, max(1, int(tick)), max(1, int(2 * tick) - 1),
                                        int(4 * tick) + 1])
                    put(1, width)
        put(1, bit * rng.choice([0, 0.2, 0.5, 1.0, 1.5, 3.0]))
    return [(cycle, level) for cycle, level in transitions if cycle < end]


def _line_wait_cover(trace, frames, oversample, bit_cycles, cover):
    """Counts, from the per-clock trace, what the resynchronization streams
    exercised: LINE_WAIT entered from each stop bit, held for more than a
    bit time, a filtered-out pulse inside it, a falling edge in it that
    edge_lock keeps out of the edge register (an edge loaded in it is
    counted too), an adoption held off by it, a good frame right after
    it, and the 8x set cycles (a last stop sample of 1 on a low filtered
    line, which goes to HUNT)."""
    states = trace["states"]
    runs, start = [], None
    for cycle, state in enumerate(states):
        if state == LINE_WAIT and start is None:
            start = cycle
            cover["from_" + STATE_NAMES[states[cycle - 1]]] += 1
        elif state != LINE_WAIT and start is not None:
            runs.append((start, cycle))
            start = None
    for first, after in runs:
        cover["held_over_a_bit"] += after - first > bit_cycles
        cover["pulse_filtered"] += any(first <= c < after - 4 * bit_cycles // oversample
                                       for c in trace["line_wait_pulses"])
        following = [f for f in frames if f.start_cycle >= after]
        if following and following[0].good:
            cover["good_frame_after"] += 1
    cover["edge_loaded"] += len(trace["line_wait_edges"])
    cover["set_cycles"] += len(trace["set_cycles"])
    cover["edge_held"] += len(trace["line_wait_held"])
    cover["adopted_in_line_wait"] += bool(trace["line_wait_pending"])


# High runs of exactly three tick samples between a load and a falling edge
# (spec 4.4): from the clock before the first tick sample through the third
# one's clock (edge_lock releases on the third tick through high_early), from
# the first one's clock through the third one's (no release), and from the
# first one's clock through the clock after the third (release then).
START_EDGE_SHAPES = ("early", "on_tick", "late")


def _start_edge_trial(rng):
    """A stream aimed at the start-edge lock, ticks two to six clocks apart:
    groups of a low pulse that the filter passes (often a false start), a
    high run of three tick samples shaped as in START_EDGE_SHAPES, and a
    frame whose start edge ends that run. Returns (oversample, pending
    copies, rx_i transitions, end cycle, [(shape, cycle in which sync_i
    falls at the run's end)])."""
    from model.ot_types import ChCfg
    oversample = rng.choice([8, 16])
    cfg = ChCfg(enable=1, data_bits=rng.randint(5, 9), parity=rng.randint(0, 2),
                two_stop=rng.randint(0, 1), trig_framing_en=1,
                baud_inc=rng.choice([1 << 23, 6_000_001, 3_000_000]))
    adopt = rng.randint(0, 5)
    pend = [(adopt, cfg)]
    groups = rng.randint(2, 3)
    frame_bits = 1 + cfg.data_bits + (cfg.parity != PAR_NONE) + 1 + cfg.two_stop
    tick_count = (groups * (frame_bits + 8) + 4) * oversample
    period = (1 << ACC_W) / cfg.baud_inc
    # The copy is adopted in its own cycle (HUNT is an idle point), its
    # increment taken from the next cycle on (spec 2.3).
    ticks = tick_cycles([(adopt + 1, cfg.baud_inc)], int((tick_count + 8) * period) + adopt + 8)
    # sync_i is rx_i one cycle later: a level of sync_i from cycle c is an
    # rx_i transition at c - 1.
    transitions, runs = [], []
    level, pos = 1, 2 * oversample

    def move(new_level, cycle):
        nonlocal level
        if new_level != level:
            transitions.append((cycle - 1, new_level))
            level = new_level

    def hold(new_level, count, on_tick=False):
        """sync_i at new_level for the next count tick samples (from the
        first one's clock with ``on_tick``)."""
        nonlocal pos
        move(new_level, ticks[pos] if on_tick else rng.randint(ticks[pos - 1] + 1, ticks[pos]))
        pos += count

    for _ in range(groups):
        # At 8x a low of two tick samples begins on the first one's clock:
        # with the high run from the third tick's clock it lasts under two
        # tick periods, never long (spec 4.6), so that the start edge behind
        # the high run, not a long start, takes the frame (spec 4.3).
        low_count = rng.randint(2, 8) if oversample == 16 else rng.randint(2, 5)
        hold(0, low_count, on_tick=oversample == 8 and low_count == 2)
        shape = rng.choice(START_EDGE_SHAPES)
        first = ticks[pos]
        if shape == "early":
            move(1, rng.randint(ticks[pos - 1] + 1, first - 1))
        else:
            move(1, first)
        fall = ticks[pos + 2] + (2 if shape == "late" else 1)
        move(0, fall)
        runs.append((shape, fall))
        pos += 3 + oversample
        for _ in range(frame_bits - 2):
            hold(rng.getrandbits(1), oversample)
        hold(1, oversample * (1 + cfg.two_stop) + rng.randint(0, 3 * oversample))
    end = ticks[pos] + 4 * int(period * oversample)
    return oversample, pend, transitions, end, runs


# Disabled phases of the disabled-edge streams (spec 2.1, 3, 4.4): the reset
# configuration (no ticks), an enable with a zero increment (adopts as
# disabled, no ticks), and enable 0 with the increment kept (the generator
# runs whatever enable is).
DISABLED_KINDS = ("reset", "zero_inc", "enable_0")


def _disabled_edge_trial(rng):
    """Episodes of a channel that is disabled while its line carries falling
    edges, then enabled, with a frame whose start edge comes after 0, 1 or 2
    high tick samples: after the first ticks of the enable when the disabled
    channel has none (sometimes with the line still low for one or two tick
    samples after the enable, then high for under three), after the end of
    a low pulse under two ticks when it has ticks. With fewer high tick
    samples before the start edge than low ones before them, the filter's
    count is short of saturation there and the filter flips on the first or
    second low tick sample of the start bit (spec 4.3, a negative 8x lead).
    An arm between the last disabled edge and that start edge where there
    is room. Returns (oversample, pending copies, rx_i transitions, end
    cycle, arm cycles, [(kind, enable adoption cycle, cycle in which sync_i
    falls for the frame, high tick samples before it, armed, frame data, low
    tick samples before those high ones, low at the enable)])."""
    from model.ot_types import ChCfg
    oversample = rng.choice([8, 16])
    cfg = ChCfg(enable=1, data_bits=8, idle_gap=rng.choice([0, 1]),
                baud_inc=rng.choice([1 << 23, 6_000_001, 4_000_000, 3_000_000]))
    period = (1 << ACC_W) / cfg.baud_inc
    pend, levels, arms, plan = [], [], [], []
    schedule = []               # (cycle, baud_inc) from adoption + 1, as in spec 2.3
    cycle = rng.randint(5, 30)
    episodes = rng.randint(1, 3)

    def ticks_until(horizon):
        return tick_cycles(schedule, horizon)

    for episode in range(episodes):
        kind = rng.choice(DISABLED_KINDS if episode else DISABLED_KINDS[:2])
        if episode or kind != "reset":
            off = {"reset": ChCfg(),
                   "zero_inc": ChCfg(enable=1, baud_inc=rng.choice([0, 1 << 31])),
                   "enable_0": copy.deepcopy(cfg)}[kind]
            if kind == "enable_0":
                off.enable = 0
            pend.append((cycle, off))
            schedule.append((cycle + 1, clamp_ch_cfg(off).baud_inc))
            cycle += rng.randint(2, 20)
        horizon = cycle + int(40 * oversample * period) + 4000
        ticks = ticks_until(horizon)
        if kind == "enable_0":
            # Low pulses of zero to two tick samples, high runs of four tick
            # samples and more between them: the filter never flips. The
            # high tick samples after the last one may be fewer than its low
            # ones, leaving the filter's count short of saturation at the
            # start edge.
            for _ in range(rng.randint(1, 4)):
                low_samples = rng.randint(0, 2)
                index = bisect_right(ticks, cycle) + rng.randint(4, 12)
                if low_samples:
                    fall = rng.randint(ticks[index - 1] + 1, ticks[index])
                    rise = rng.randint(ticks[index + low_samples - 1] + 1,
                                       ticks[index + low_samples])
                else:
                    fall = rng.randint(ticks[index - 1] + 1, ticks[index] - 1)
                    rise = rng.randint(fall + 1, ticks[index])
                levels += [(fall, 0), (rise, 1)]
                cycle = rise
            last_fall, rise = levels[-2][0], levels[-1][0]
            first = bisect_right(ticks, rise - 1)       # first high tick sample
            # no room for none when that sample is the rise's own clock
            high = rng.randint(0 if ticks[first] > rise else 1, 2)
            low_end = max(ticks[first + high - 1], rise) if high else rise
            start = rng.randint(low_end + 1, ticks[first + high])
            enable_at = rng.randint(rise, start - 1)
            low_at_enable = False
        else:
            # Any traffic: the filter has no ticks to move on.
            for _ in range(rng.randint(1, 6)):
                fall = cycle + rng.choice([1, 2, 3, 5, 20, 80])
                rise = fall + rng.choice([1, 2, 3, 5, 20, 80, 300])
                levels += [(fall, 0), (rise, 1)]
                cycle = rise
            last_fall, rise = levels[-2][0], levels[-1][0]
            low_at_enable = rng.random() < 0.4
            if low_at_enable:
                # The last low stretch goes on past the enable.
                levels.pop()
                enable_at = last_fall + rng.choice([0, 1, 2, 6, 12])
            else:
                enable_at = rise + rng.choice([1, 2, 6, 12, 40])
            schedule.append((enable_at + 1, cfg.baud_inc))
            ticks = ticks_until(horizon)
            first = bisect_right(ticks, enable_at)
            if low_at_enable:
                # One or two low tick samples after the enable (the filter
                # does not flip), then the rise and under three high ones.
                low_samples = rng.randint(1, 2)
                rise = rng.randint(ticks[first + low_samples - 1] + 1,
                                   ticks[first + low_samples])
                levels.append((rise, 1))
                first += low_samples
                high = rng.randint(0 if ticks[first] > rise else 1, 2)
                low_end = max(ticks[first + high - 1], rise) if high else rise
            else:
                low_samples = 0
                high = rng.randint(0, 2)
                low_end = ticks[first + high - 1] if high else enable_at
            start = rng.randint(low_end + 1, ticks[first + high])
        if kind == "enable_0":
            schedule.append((enable_at + 1, cfg.baud_inc))
            ticks = ticks_until(horizon)
        pend.append((enable_at, copy.deepcopy(cfg)))
        armed = start - last_fall >= 6 and rng.random() < 0.7
        if armed:
            arms.append(rng.randint(last_fall + 1, start - 3))
        # The frame, its bit edges between the same two ticks as in the
        # start bit, then idle for two to four bit times.
        pos = bisect_right(ticks, start - 1)           # first low tick sample
        lag = ticks[pos] - start
        data = rng.getrandbits(8)
        levels.append((start, 0))
        for bit in range(1, 10):
            level = (data >> (bit - 1)) & 1 if bit < 9 else 1
            index = pos + oversample * bit
            levels.append((max(ticks[index] - lag, ticks[index - 1] + 1), level))
        plan.append((kind, enable_at, start, high, armed, data, low_samples, low_at_enable))
        cycle = ticks[pos + oversample * (10 + rng.randint(2, 4))]
    levels = normalize(levels)
    return oversample, pend, [(c - 1, level) for c, level in levels], cycle, arms, plan


def _disabled_edge_check(count=120):
    """Disabled-edge streams (_disabled_edge_trial): the event model against
    the per-clock simulation, every frame as sent with the timestamp of its
    own start edge, kept across the arm before it; that start edge is one a
    lock judged by high runs alone would have kept out, and so are edges
    loaded while disabled. At 8x each frame's lead is the filter's count
    short of saturation at its start edge, min(0, high - low) tick samples
    (spec 4.2, 4.3), and the lead of every start agrees with _lead_oracle.
    Must exercise every disabled kind, 0 to 2 high tick samples, both
    rates, an arm, the line low at an enable, and at 8x the leads -2, -1
    and 0.

    At 8x a low stretch that began while the channel was disabled can be
    long (spec 4.6, measured from the stretch's first cycle) after the
    enable; it left edge_lock clear (spec 4.4), so it arms no long start
    (spec 4.3) and the episode's frame still starts on its own start edge
    with the checks above. Such episodes must occur; they are counted
    ("long_low_at_enable_os8") and kept in
    _disabled_edge_check.long_at_enable (trial, enable cycle, the stretch's
    first cycle and its last long cycle of sync). A frame that a long start
    takes (the generator's phase beginning at 0 with the enable can make
    the run from its own start edge long on its second tick sample, before
    the filter's third) must have its samples placed for its edge's own
    first tick, as the flip's lead places them. Returns the counts."""
    import random
    from collections import Counter
    rng = random.Random("rx-model-self-check-disabled-edge")
    cover = Counter()
    _disabled_edge_check.long_at_enable = []
    for trial in range(count):
        oversample, pend, transitions, end, arms, plan = _disabled_edge_trial(rng)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        ts_of = lambda c: 9 + 5 * c  # noqa: E731  distinct value per cycle
        trace, frames = _compare(f"disabled edge {trial}", model, pend, transitions, end,
                                 oversample, ts_of, arm_cycles=arms)
        assert model.adopt_cycles == [c for c, _ in pend], (trial, model.adopt_cycles, pend)
        # the episodes whose low stretch at the enable is long after it (in
        # a cycle after the last tick before the enable)
        ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
        long_cycles = low_run_cycles(trace["sync"], ticks, trace["phase"]) \
            if oversample == 8 else []
        for item in plan:
            before = ticks[bisect_right(ticks, item[1]) - 1] if bisect_right(ticks, item[1]) \
                else -1
            low = [cycle for cycle in long_cycles if before < cycle < item[2]]
            if low:
                first = low[0]
                while trace["sync"][first - 1] == 0:
                    first -= 1
                _disabled_edge_check.long_at_enable.append((trial, item[1], first, low[-1]))
                cover[f"long_low_at_enable_os{oversample}"] += 1
        assert not model.dropped, (trial, "frames dropped", model.dropped)
        got = [(f.edge_cycle, f.ts, f.data, f.parity_err, f.framing_err, f.brk) for f in frames]
        want = [(item[2], ts_of(item[2]), item[5], 0, 0, 0) for item in plan]
        assert got == want, (trial, plan, got)
        unlocked = dict(trace["unlocked_loads"])
        lead_of = dict(model.starts)
        long_of = {cycle: base for cycle, base, _ in model.long_starts}
        if oversample == 8:
            assert model.starts == _lead_oracle(trace), (trial, model.starts)
            placements = _start_placements(trace)
        for (kind, _, start, high, armed, _, low, low_at_enable), frame in zip(plan, frames):
            assert unlocked.get(start) == 1, (trial, "start edge not one a lock kept out",
                                              kind, start, trace["unlocked_loads"])
            cover[kind] += 1
            cover[f"high_{high}_os{oversample}"] += 1
            cover["armed_kept"] += armed
            cover[f"low_at_enable_os{oversample}"] += low_at_enable
            if oversample == 8 and frame.place_cycle in long_of:
                # A long start (spec 4.3): the run from the start edge is long
                # on its second tick sample where the generator's phase began
                # at 0 with the enable (spec 4.6), a tick before the flip; it
                # places the samples for the edge's own first tick too.
                placed = placements[frame.place_cycle]["placed"] - bisect_right(ticks, start - 1)
                assert placed == 0, (trial, kind, start, "long start placed", placed)
                cover[f"long_start_base_{long_of[frame.place_cycle]}"] += 1
            elif oversample == 8:
                lead = lead_of[frame.place_cycle]
                assert lead == min(0, high - low), (trial, kind, start, high, low, lead)
                cover[f"lead_{lead}".replace("-", "minus")] += 1
        cover["disabled_loads_let_in"] += sum(1 for _, enable in unlocked.items() if not enable)
    wanted = list(DISABLED_KINDS) + ["armed_kept", "disabled_loads_let_in"] + [
        f"high_{high}_os{os}" for high in range(3) for os in (8, 16)] + [
        "low_at_enable_os8", "low_at_enable_os16", "lead_minus2", "lead_minus1", "lead_0",
        "long_low_at_enable_os8"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"disabled-edge cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


# Rows of spec 4.3's placement table: the start edge before S with the line
# high on S or the tick after it, before S otherwise or on S or the tick
# after it, and later.
PLACE_ROWS = ("before_s_high", "near_s", "later")


def _start_placements(trace):
    """Spec 4.3's placement table read directly from a per-clock trace, in
    tick indices, for every HUNT->START cycle H: E the last tick before H, A
    the first tick at or after the start edge, whatever it samples (the
    last load of the edge register before H whose first tick is on E or
    before), B the one at or after the next edge (the first falling edge of
    sync after that load with the filtered line high, which the lock kept
    out of the register) if that is on E or before, else A; S the stop
    reference ticks of the frames before: a frame's last stop sample tick
    (trace "last_stop_ticks") less its shift, the ticks from Z to where
    its own samples were placed (0..2). The row (PLACE_ROWS): "near_s" for A on S
    or on the tick after S; for A in DATA, PARITY, STOP1 or STOP2 with the
    S of that frame not yet come "before_s_high" with sync high on the last
    S up to E or on the tick after it (up to E), else "near_s"; otherwise,
    or after a later load whose first tick has not come, "later". Y and Z
    by the row, the samples placed for max(Y, min(E - 4, Z + 2)); A and B
    at most seven ticks before E, the ages capped at 7. At a long start
    (trace "long_starts", spec 4.3 "Long start" and "Which edge Y is") Y and
    Z are B whatever the row (A where no next edge came), as far as the
    4-bit ages reach, and Y at most seven ticks back: to START for Y up to
    five ticks before E, else to DATA; where B is two ticks before E and A
    seven the start edge is kept in reserve (trace "long_alts", which must
    hold exactly those), and one whose re-qualification read 1 at its tick
    ("A") has its samples placed for A (``placed``, ``est`` = E - placed,
    as for a long start to DATA for A; ``start_est`` is the estimate it
    started with, B's, whose lead the start records). H is the cycle that
    places the start: its HUNT->START cycle, or the adoption cycle that
    deferred it (trace "starts"). The S ticks so found must be the trace's
    "stop_ref_ticks". Returns {H: dict(row, E, A, B, Y, Z, placed, est,
    shift, long, alt, start_est)}, ``alt`` the outcome of a start edge kept
    in reserve (None: not kept)."""
    from bisect import bisect_left
    ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
    sync, line, states = trace["sync"], trace["line"], trace["states"]
    loads = trace["edge_loads"]
    load_set = set(loads)
    # the first tick after each HUNT->START cycle, and each frame's last
    # stop sample tick by the start it follows
    start_ticks = [bisect_left(ticks, start) for start, _ in trace["starts"]]
    sample_stop_of = {}
    for cycle in trace["last_stop_ticks"]:
        index = bisect_left(ticks, cycle)
        sample_stop_of[bisect_right(start_ticks, index) - 1] = index
    # S of each frame before the start looked at, in tick indices: its last
    # stop sample tick less its shift
    stops, stop_set = [], set()

    def first_tick(cycle):
        return bisect_left(ticks, cycle)

    out = {}
    long_state = {cycle: state for cycle, _, state in trace["long_starts"]}
    alt_of = {cycle: how for cycle, _, how in trace["long_alts"]}
    for number, (start, _) in enumerate(trace["starts"]):
        last = bisect_left(ticks, start) - 1
        earlier = [(first_tick(cycle), cycle) for cycle in loads if cycle < start]
        taken = [item for item in earlier if item[0] <= last]
        row = "later"
        if taken:
            first_a, load = max(taken)
            first_b = first_a
            falls = [cycle for cycle in range(load + 1, start)
                     if not sync[cycle] and sync[cycle - 1] and line[cycle]
                     and cycle not in load_set]
            if falls and first_tick(falls[0]) <= last:
                first_b = first_tick(falls[0])
            # the frame followed at A (the last start before it) past its S
            owner = bisect_right(start_ticks, first_a) - 1
            passed = owner >= 0 and any(start_ticks[owner] <= index < first_a
                                        for index in stops)
            if not any(load < cycle < start for cycle in loads):
                if first_a in stop_set or first_a - 1 in stop_set:
                    row = "near_s"
                elif states[ticks[first_a]] in (DATA, PARITY, STOP1, STOP2) and not passed:
                    recent = [index for index in stops if index <= last]
                    gap = bool(recent) and (sync[ticks[recent[-1]]] or (
                        recent[-1] + 1 <= last and sync[ticks[recent[-1] + 1]]))
                    row = "before_s_high" if gap else "near_s"
        else:
            first_a = first_b = last - AGE_SAT

        def edges(reach):
            """(A, B, Y, Z) with A and B at most ``reach`` ticks before E."""
            a, b = max(first_a, last - reach), max(first_b, last - reach)
            if row == "before_s_high":
                return a, b, b, b
            if row == "near_s":
                return a, b, min(b, a + LATE_MAX), a
            return a, b, a, a

        # the estimate reads the ages capped at 7
        edge_a, edge_b, follow, bound = edges(AGE_MAX)
        placed = max(follow, min(last - FLIP_AGE_MAX, bound + LATE_MAX))
        alt = None
        if start in long_state:
            # the long start: Y is B (A without a next edge) as the 4-bit
            # ages hold it (to 15), at most seven ticks back, Z = Y (shift
            # 0), whatever the row; with B two ticks back and A seven (age
            # as it is) the start edge is kept in reserve, and a
            # re-qualification that reads 1 at its tick places the samples
            # for A instead
            edge_a, edge_b = edges(AGE_SAT)[:2]
            placed = follow = bound = edge_b
            assert last - placed <= LONG_BASE_MAX, ("a long start beyond seven ticks", start)
            assert long_state[start] == (START if last - placed < REQUAL_AGE else DATA), (
                "a long start into the wrong state", start, long_state[start])
            reserve = last - placed == FILTER_DELAY and last - first_a == LONG_ALT_AGE
            assert reserve == (start in alt_of), ("the start edge kept in reserve or not, "
                                                  "against the ages", start, alt_of)
            alt = alt_of.get(start)
            if alt == "A":
                placed = follow = bound = edge_a
        elif start in alt_of:
            raise AssertionError(("the start edge kept in reserve without a long start", start))
        assert 0 <= placed - bound <= LATE_MAX, ("placed more than two ticks after Z", start)
        out[start] = dict(row=row, E=last, A=edge_a, B=edge_b, Y=follow, Z=bound,
                          placed=placed, est=last - placed, shift=placed - bound,
                          long=start in long_state, alt=alt,
                          start_est=last - (edge_b if alt == "A" else placed))
        if number in sample_stop_of:
            stops.append(sample_stop_of[number] - (placed - bound))
            stop_set.add(stops[-1])
    got = [ticks[index] for index in stops]
    assert got == trace["stop_ref_ticks"], ("stop reference ticks differ from the placement "
                                            "table's", got, trace["stop_ref_ticks"])
    return out


def _lead_oracle(trace):
    """The lead of every start by spec 4.3's placement table
    (_start_placements): two ticks less than est, the distance of the tick
    the samples are placed for from E (for a long start that turned to its
    start edge in reserve, the one it was placed for at its start). Returns
    [(H, lead)]."""
    placements = _start_placements(trace)
    return [(start, placements[start]["start_est"] - FILTER_DELAY)
            for start, _ in trace["starts"]]


# Spec 4.3's margins at the start edge, in ticks from the frame's own first
# tick (the first tick at or after its start edge): behind a low pulse in
# the previous frame's last stop bit the frame is placed for its own edge
# (a high pulse early in its start bit moves it by 0..+2), except one tick
# before it behind a pulse on S - 1 to S + 1 (the placement table's second
# row); a high pulse early in the start bit of a frame on a clean line
# moves it by 0..+2, a low pulse on an idle line less than three ticks
# before the start edge by -3..0. A high pulse on the start bit's first
# tick samples leaves the edge's first tick where it is (the ages count
# from it whatever it samples): 0..+2 as well.
BEHIND_STOP_PULSE_OFFSETS = (0,)
BEHIND_START_PULSE_OFFSETS = (0, 1, 2)
BEHIND_PULSE_ON_S_OFFSETS = (-1,)
START_PULSE_OFFSETS = (0, 1, 2)
START_PULSE_ON_FIRST_SAMPLES_OFFSETS = START_PULSE_OFFSETS
IDLE_PULSE_OFFSETS = (-3, -2, -1, 0)


# Start-bit shapes of the start-estimate streams (spec 4.3, 4.4): a high run
# of exactly three tick samples from the first one's clock to the third's
# (the longest pulse under two ticks where the tick spacing allows it; the
# filter rejects it) starting on the k-th low tick sample of the start bit,
# a high pulse of up to ceil(2P) clock samples anywhere in the start bit, a
# low pulse of up to ceil(2P) clock samples (or of exactly three tick
# samples, from the first's clock to the third's, where those span under
# two tick periods) ending one or two tick samples before the start edge,
# a start edge on the clock of a tick sample with the line high for the
# one clock after the third low tick sample (the filter's flip abandoned, then
# completed on the fourth; the falling edge after that clock, on a high
# filtered line, is the next edge, which a start edge after S does not
# follow: lead 1, the samples placed for the start edge), or none. The
# placements spec 4.3's margins allow, in ticks from the start bit's first
# tick sample: 0..+2 after a high pulse in the start bit (also for a run
# on its first three tick samples), -3..0 after a low pulse just before
# it, 0 for the others.
START_BIT_SHAPES = ("rejected_high", "short_high", "low_before", "abandoned", "none")
START_BIT_OFFSETS = {"rejected_high": START_PULSE_OFFSETS, "short_high": START_PULSE_OFFSETS,
                     "low_before": IDLE_PULSE_OFFSETS, "abandoned": (0,), "none": (0,)}


def _start_estimate_trial(rng):
    """8x 8N1 frames at nominal timing, ticks two to six clocks apart, each
    with one pulse under two ticks in or just before its start bit shaped
    as in START_BIT_SHAPES. Returns (pending copies, rx_i transitions, end
    cycle, [(shape, k, data, first tick sample of the start bit)] per
    frame)."""
    from model.ot_types import ChCfg
    oversample = 8
    cfg = ChCfg(enable=1, data_bits=8, idle_gap=1,
                baud_inc=rng.choice([1 << 23, 6_000_001, 4_000_000, 3_000_000]))
    adopt = rng.randint(0, 5)
    pend = [(adopt, cfg)]
    count = rng.randint(3, 6)
    period = (1 << ACC_W) / cfg.baud_inc
    ticks = tick_cycles([(adopt + 1, cfg.baud_inc)],
                        int((count * 16 + 24) * oversample * period) + adopt + 8)
    levels = []                 # (cycle, level) of sync_i
    plan = []
    # clock samples of the longest pulse shorter than two ticks (spec 4.2)
    longest = -(-2 * (1 << ACC_W) // cfg.baud_inc)
    pos = 3 * oversample
    for _ in range(count):
        shape = rng.choice(START_BIT_SHAPES)
        k = rng.randint(0, 5) if shape == "rejected_high" else -1
        data = rng.getrandbits(8)
        # every bit edge the same number of clocks before its first tick sample
        lag = rng.randint(0, max(0, int(period) - 2))
        if shape == "rejected_high" and k == 0:
            lag = max(lag, 1)           # the line low on a clock before the pulse
        elif shape == "abandoned":
            lag = 0

        def edge(index):
            return max(ticks[index] - lag, ticks[index - 1] + 1)

        if shape == "low_before":
            # one or two high tick samples between the pulse and the edge
            first = pos - rng.randint(1, 2)
            if rng.random() < 0.4 and \
                    (ticks[first - 1] - ticks[first - 3]) * cfg.baud_inc < 2 << ACC_W:
                # three tick samples, from the first's clock to the third's,
                # where those span under two tick periods (never long, 4.6)
                low_from, low_to = ticks[first - 3], ticks[first - 1]
            else:
                low_to = rng.randint(ticks[first - 1], ticks[first] - 1)
                low_from = low_to + 1 - rng.randint(1, longest)
            levels += [(low_from, 0), (low_to + 1, 1)]
        levels.append((edge(pos), 0))
        if shape == "rejected_high":
            levels += [(ticks[pos + k], 1), (ticks[pos + k + 2] + 1, 0)]
        elif shape == "abandoned":
            levels += [(ticks[pos + 2] + 1, 1), (ticks[pos + 2] + 2, 0)]
        elif shape == "short_high":
            high_from = rng.randint(ticks[pos] + 1, ticks[pos + 5])
            levels += [(high_from, 1),
                       (min(high_from + rng.randint(1, longest), ticks[pos + 7]), 0)]
        for bit in range(1, 10):
            level = (data >> (bit - 1)) & 1 if bit < 9 else 1
            levels.append((edge(pos + oversample * bit), level))
        plan.append((shape, k, data, pos))
        pos += oversample * (10 + rng.randint(2, 4))
    end = ticks[pos]
    transitions = [(cycle - 1, level) for cycle, level in levels]
    return pend, transitions, end, plan


def _start_estimate_check(count=120):
    """Start-estimate streams (_start_estimate_trial): event model against
    the per-clock simulation, both against _lead_oracle on every start,
    every frame as sent (one pulse under two ticks each, target 3) and
    placed within START_BIT_OFFSETS of its start bit's first tick sample.
    Must exercise every shape, the rejected high run on every low tick
    sample of the start bit up to the sixth, every lead from 0 to 2, and low
    samples after three high ones that reset no age. Returns the counts."""
    import random
    from collections import Counter
    rng = random.Random("rx-model-self-check-start-estimate")
    cover = Counter()
    for trial in range(count):
        pend, transitions, end, plan = _start_estimate_trial(rng)
        model = RxModel(8)
        for item in pend:
            model.set_cfg(*item)
        label = f"start estimate {trial}"
        trace, frames = _compare(label, model, pend, transitions, end, 8, lambda c: 5 + 3 * c)
        assert model.starts == _lead_oracle(trace), (trial, model.starts, _lead_oracle(trace))
        placements = _start_placements(trace)
        ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
        sync = trace["sync"]
        # each frame's start edge: the fall of sync onto its first low tick sample
        items = [dict(start_edge=max(c for c in range(ticks[first_low - 1] + 1,
                                                       ticks[first_low] + 1)
                                     if not sync[c] and sync[c - 1]),
                      shape=shape, k=k, data=data, first_low=first_low)
                 for shape, k, data, first_low in plan]
        edges = [item["start_edge"] for item in items] + [NEVER]

        def report(index, what):
            texts = [_frame_trace(trace, placements, edges[back],
                                  f"{items[back]['data']:#04x} (shape {items[back]['shape']} "
                                  f"{items[back]['k']})", frames, edges[back + 1])
                     for back in (index - 1, index) if back >= 0]
            _finding("start estimate", f"{label}: frame {index} {what}; channel adopts "
                     f"baud_inc {pend[0][1].baud_inc} (ACC_W {ACC_W}, 8N1) in cycle "
                     f"{pend[0][0]}; cycles of sync (rx_i one cycle earlier)\n  "
                     + "\n  ".join(texts))

        for index, (item, (got, false_starts)) in enumerate(
                zip(items, _frames_by_plan(items, frames, model))):
            shape, k, first_low = item["shape"], item["k"], item["first_low"]
            cover[shape if k < 0 else f"{shape}_{k}"] += 1
            if [(f.data, f.parity_err, f.framing_err, f.brk) for f in got] != [
                    (item["data"], 0, 0, 0)] or false_starts:
                cover[f"{shape}_not_as_sent"] += 1
                report(index, "not as sent")
                continue
            frame, = got
            offset = placements[frame.place_cycle]["placed"] - first_low
            allowed = START_PULSE_ON_FIRST_SAMPLES_OFFSETS if (shape, k) == (
                "rejected_high", 0) else START_BIT_OFFSETS[shape]
            if offset not in allowed:
                report(index, f"placed {offset:+d} ticks from its first low tick sample, "
                       f"outside {allowed}")
            cover[f"{shape}_placed_{offset}".replace("-", "minus")] += 1
        for _, lead in model.starts:
            cover[f"lead_{lead}"] += 1
        cover["kept_runs"] += len(trace["kept_runs"])
    wanted = ["short_high", "low_before", "abandoned", "none", "lead_0", "lead_1", "lead_2",
              "kept_runs"] + [
        f"rejected_high_{k}" for k in range(6)]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"start-estimate cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


def _random_trial(rng):
    """A short random channel stream: (oversample, pending copies, rx_i
    transitions, end cycle)."""
    from model.ot_types import ChCfg, baud_inc_for
    oversample = rng.choice([8, 16])
    cfg = ChCfg(enable=1, data_bits=rng.randint(3, 11), parity=rng.randint(0, 3),
                two_stop=rng.randint(0, 1), idle_gap=rng.choice([0, 1, 2]),
                trig_parity_en=rng.randint(0, 1), trig_framing_en=rng.randint(0, 1),
                trig_break_en=rng.randint(0, 1))
    cfg.baud_inc = rng.choice([baud_inc_for(115200 * 16, oversample) // 16 * 4,
                               (1 << 24) - 1, 1 << 23, 3_000_000, 6_000_001])
    pend = [(rng.randint(0, 5), cfg)]
    if rng.random() < 0.5:
        other = copy.deepcopy(cfg)
        other.baud_inc = rng.choice([2_000_000, 5_000_000, (1 << 24) - 1])
        other.two_stop ^= 1
        pend.append((rng.randint(50, 600), other))
    # Later copies (spec 2.3): the same settings again (adopted at once in any
    # state), the same with bits above ACC_W set, disabled, an enable with a
    # zero increment (adopts as disabled), or the first settings back.
    for _ in range(rng.choice([0, 0, 1, 2, 3])):
        base = copy.deepcopy(pend[-1][1])
        kind = rng.choice(["same", "same_high_bits", "disable", "zero_inc", "first"])
        if kind == "same_high_bits":
            base.baud_inc |= 1 << 30
        elif kind == "disable":
            base.enable = 0
        elif kind == "zero_inc":
            base.baud_inc = rng.choice([0, 1 << 31])
        elif kind == "first":
            base = copy.deepcopy(cfg)
        pend.append((rng.randint(pend[-1][0] + 1, pend[-1][0] + 900), base))
    end = rng.randint(300, 2500)
    transitions, cycle, level = [], rng.randint(0, 40), 1
    while cycle < end:
        level ^= 1
        transitions.append((cycle, level))
        cycle += rng.choice([1, 2, 3, 5, 8, 13, 30, 60, 90, 200])
    return oversample, pend, transitions, end


def _resync_trial(rng):
    """A stream aimed at LINE_WAIT: (oversample, pending copies, rx_i
    transitions, end cycle, clocks per tick)."""
    from model.ot_types import ChCfg
    oversample = rng.choice([8, 16])
    cfg = ChCfg(enable=1, data_bits=rng.randint(5, 9), parity=rng.randint(0, 2),
                two_stop=rng.randint(0, 1), idle_gap=rng.choice([0, 1]), trig_framing_en=1,
                baud_inc=rng.choice([(1 << 24) - 1, 1 << 23, 6_000_001, 3_000_000]))
    pend = [(rng.randint(0, 5), cfg)]
    tick = (1 << ACC_W) / cfg.baud_inc
    end = int(rng.randint(40, 90) * oversample * tick)
    if rng.random() < 0.6:
        # A second copy pending from a random cycle: sometimes inside LINE_WAIT,
        # which is no idle point.
        other = copy.deepcopy(cfg)
        other.idle_gap ^= 1
        pend.append((rng.randint(end // 4, end // 2), other))
    transitions = _resync_stream(rng, cfg, oversample, end)
    return oversample, pend, transitions, end, tick


def _clear_oracle(frames, ts_clear, ready=lambda c: 1, end=None):
    """Spec 4.4 read directly, from the frames of a run without clears: a
    frame is dropped by the first ts_clear cycle C with edge load <= C <= its
    completion (the edge value it took was loaded before or in C, or C came
    while it ran); of its events only those before C are raised. A frame
    that completes is then offered from the cycle after; it is discarded if
    a ts_clear cycle comes before the first cycle with ready (spec 4.4, 4.5).
    Returns (completed, dropped, discarded) as lists of field dicts, the
    last with the discarding cycle under "discard_cycle"."""
    clears = sorted(ts_clear)
    clear_set = set(clears)
    completed, dropped, discarded = [], [], []
    for frame in frames:
        first = next((c for c in clears if frame.edge_cycle <= c <= frame.done_cycle), None)
        want = {name: getattr(frame, name) for name in FIELDS_CMP}
        if first is None:
            completed.append(want)
            cycle = frame.done_cycle + 1
            while (end is None or cycle < end) and not ready(cycle):
                if cycle in clear_set:
                    discarded.append(dict(want, discard_cycle=cycle))
                    break
                cycle += 1
            continue
        if frame.data_done_cycle >= first:
            want["data_done_cycle"] = -1
        if frame.strobe_cycle >= first:
            want.update(strobe_cycle=-1, trigger=0, hit=0, capt=0)
        want.update(done_cycle=-1, dropped=1, drop_cycle=first)
        dropped.append(want)
    return completed, dropped, discarded


CLEAR_PLACES = ("in_frame", "hunt_to_start", "with_edge_load", "stale_edge_in_hunt",
                "at_data_done", "at_strobe", "at_done", "in_stop2", "in_line_wait",
                "in_break_wait", "edge_in_window_0", "edge_in_window_1", "edge_in_window_2",
                "edge_after_window", "done_before_window", "then_new_edge")


def _ready_pattern(rng, end):
    """frame_ready_i per cycle: random, never low for more than 8 cycles in a
    row, so that a frame is always taken long before the next completes."""
    out, low = [], 0
    for _ in range(end + 1):
        level = int(low >= 8 or rng.random() < 0.35)
        low = 0 if level else low + 1
        out.append(level)
    return out


CLEAR_CHECK_SEED = "rx-model-self-check-ts-clear"


def _clear_check(count=300):
    """ts_clear (spec 4.4): arms placed from a run without them (the
    receiver's path on the line does not depend on them) at every kind of
    place in CLEAR_PLACES, each arm a window of three ts_clear cycles, with
    a random frame_ready; the event model and FrameRegister against the
    per-clock simulation, against the declarative rule of _clear_oracle, and
    with the same receiver state in every cycle as without clears. The
    streams are random ones, ones aimed at LINE_WAIT and, for the start edge
    loaded in a START that ends as a false start, ones aimed at the
    start-edge lock. Each trial has its own seed, the base seed and the
    trial's index, so that what one trial draws never moves the streams of
    the others."""
    import random
    from collections import Counter
    cover = Counter()
    for trial in range(count):
        rng = random.Random(f"{CLEAR_CHECK_SEED}-{trial}")
        kind = rng.random()
        if kind < 0.4:
            oversample, pend, transitions, end = _random_trial(rng)
        elif kind < 0.8:
            oversample, pend, transitions, end, _ = _resync_trial(rng)
        else:
            oversample, pend, transitions, end, _ = _start_edge_trial(rng)
        ts_of = lambda c: (1 << TS_W) - 500 + 7 * c  # noqa: E731  wraps, distinct
        ready_list = _ready_pattern(rng, end)
        ready = ready_list.__getitem__
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        trace, plain = _compare(f"clear base {trial}", model, pend, transitions, end,
                                oversample, ts_of, ready=ready)
        plain_states = list(model.engine.state_changes)
        states = trace["states"]
        win = TS_CLEAR_CYCLES
        # Arm cycles (each the first of its window) that put the window where named.
        places = {
            "in_frame": [c for f in plain for c in range(f.start_cycle + 1, f.done_cycle - win)],
            "hunt_to_start": [f.start_cycle - k for f in plain for k in range(win)],
            "with_edge_load": [c - k for c in trace["edge_loads"] for k in range(win)],
            "stale_edge_in_hunt": [c for f in plain for c in range(max(f.edge_cycle, 0),
                                                                     f.start_cycle - win)],
            "at_data_done": [f.data_done_cycle - k for f in plain for k in range(win)],
            "at_strobe": [f.strobe_cycle - k for f in plain for k in range(win)],
            "at_done": [f.done_cycle - k for f in plain for k in range(win)],
            "in_stop2": [c for c, state in enumerate(states) if state == STOP2],
            "in_line_wait": [c for c, state in enumerate(states) if state == LINE_WAIT],
            "in_break_wait": [c for c, state in enumerate(states) if state == BREAK_WAIT],
            "edge_in_window_0": [f.edge_cycle for f in plain if f.edge_cycle > 0],
            "edge_in_window_1": [f.edge_cycle - 1 for f in plain if f.edge_cycle > 1],
            "edge_in_window_2": [f.edge_cycle - 2 for f in plain if f.edge_cycle > 2],
            "edge_after_window": [f.edge_cycle - 3 for f in plain if f.edge_cycle > 3],
            # Completed one cycle before the window and not taken in it.
            "done_before_window": [f.done_cycle + 1 for f in plain
                                   if not ready(f.done_cycle + 1)],
            "then_new_edge": [c for f in plain if f.edge_cycle > 0
                              for c in range(max(f.edge_cycle - 40, 0), f.edge_cycle - win)],
        }
        arms = set()
        for _ in range(rng.randint(1, 4)):
            name = rng.choice([n for n in CLEAR_PLACES if places[n]] or ["in_frame"])
            if places.get(name):
                arms.add(rng.choice(places[name]))
        if rng.random() < 0.3:
            arms.add(rng.randrange(end))
        arms = sorted(c for c in arms if 0 <= c < end)
        clears = ts_clear_window(arms)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        trace_c, kept = _compare(f"clear {trial}", model, pend, transitions, end, oversample,
                                 ts_of, arm_cycles=arms, ready=ready)
        assert model.ts_clear == clears
        assert model.engine.state_changes == plain_states, \
            (trial, "a clear changed how the receiver follows the line")
        want_kept, want_dropped, want_discarded = _clear_oracle(plain, clears, ready, end)
        assert [{n: getattr(f, n) for n in FIELDS_CMP} for f in kept] == want_kept, (trial, arms)
        got_dropped = [dict({n: getattr(f, n) for n in FIELDS_CMP}, dropped=f.dropped,
                            drop_cycle=f.drop_cycle) for f in model.dropped]
        assert got_dropped == want_dropped, (trial, arms, got_dropped, want_dropped)
        got_discarded = [dict({n: getattr(f, n) for n in FIELDS_CMP}, discard_cycle=c)
                         for c, f in trace_c["register"].discarded]
        assert got_discarded == want_discarded, (trial, arms, got_discarded, want_discarded)
        # What the arms exercised, judged on the plain run.
        dropped_starts = {f["start_cycle"] for f in want_dropped}
        kept_starts = {f["start_cycle"] for f in want_kept}
        for arm in arms:
            for name in CLEAR_PLACES[:-1]:
                cover[name] += arm in places[name]
            following = [f for f in plain if f.edge_cycle > arm + win - 1]
            if following and following[0].start_cycle not in dropped_starts and not any(
                    arm + win - 1 < load < following[0].edge_cycle
                    for load in trace["edge_loads"]):
                cover["then_new_edge"] += 1
            for f in plain:
                # Stale edges in each window cycle drop the frame, one after it does not.
                for k in range(win):
                    if f.edge_cycle == arm + k and f.start_cycle in dropped_starts:
                        cover[f"stale_edge_window_cycle_{k}"] += 1
                if f.edge_cycle == arm + win and f.start_cycle in kept_starts:
                    cover["edge_after_window_kept"] += 1
        cover["frames_dropped"] += len(want_dropped)
        cover["dropped_after_strobe"] += sum(f["strobe_cycle"] >= 0 for f in want_dropped)
        cover["dropped_before_data_done"] += sum(f["data_done_cycle"] < 0 for f in want_dropped)
        cover["discarded_done_before_window"] += sum(
            f["discard_cycle"] == f["done_cycle"] + 1 for f in want_discarded)
        # A real start edge that fell in START of a false start, kept as the timestamp.
        start_loads = set(trace["start_loads"])
        cover["false_start_edge_kept"] += sum(
            f.edge_cycle in start_loads and any(f.edge_cycle < fs < f.start_cycle
                                                for fs in trace["false_starts"])
            for f in kept)
    wanted = CLEAR_PLACES + ("frames_dropped", "dropped_after_strobe",
                             "dropped_before_data_done", "stale_edge_window_cycle_0",
                             "stale_edge_window_cycle_1", "stale_edge_window_cycle_2",
                             "edge_after_window_kept", "discarded_done_before_window",
                             "false_start_edge_kept")
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"ts_clear places not exercised: {missing} ({dict(cover)})"
    _clear_check.cover = dict(cover)
    return count


# Rates of the stop-pulse streams, all at ACC_W 32: 115,200 baud at 8x (a
# tick period of 54.254 clocks), a tick period of 3.3 clocks, and one of 1.7
# clocks, under two, so that ticks come on consecutive cycles.
STOP_PULSE_ACC_W = 32
STOP_PULSE_RATES = {"p54.254": 79_164_837, "p3.3": round((1 << 32) / 3.3),
                    "p1.7": round((1 << 32) / 1.7)}
# What a frame of the stop-pulse streams carries on its stop bits: a pulse
# of the other level on exactly the three tick samples that end at a stop
# sample's tick, from the clock of the first to the clock of the third
# (the shape of a pulse under two ticks that reaches three tick samples,
# spec 4.2), low in a high first stop bit (a zero frame too, which it would
# turn into a break) or second stop bit, high in a low first stop bit of a
# frame with a framing error or of a break, or in a low second stop bit; the
# one stop bit of a frame, after a low bit, with five votes that hold three
# high ones apart (0, 1, 1, 0, 1), which the filter has not yet passed in
# the decision cycle (8x only); or nothing.
STOP_PULSE_SHAPES = ("low_on_stop1", "low_on_stop1_zero", "low_on_stop2",
                     "high_on_stop1_framing", "high_on_stop1_break", "high_on_stop2",
                     "vote_high_line_low", "clean")


def _stop_sample_tick(ticks, first_low, position, oversample):
    """Index in ``ticks`` of the sample tick of bit ``position`` (0 the start
    bit) of a frame on a clean line, from the spec's tables (4.3): the filter
    flips on the third low tick sample, the HUNT->START cycle follows it,
    tick 1 is the first tick after that cycle (a tick in that cycle is not
    counted), the lead is 0, and data bit k is sampled on tick 12 + 8k at 8x
    or 24 + 16k at 16x, the later positions each one bit on."""
    hunt_to_start = ticks[first_low + 2] + 1
    tick_one = bisect_right(ticks, hunt_to_start)
    number = 4 + 8 * position if oversample == 8 else 8 + 16 * position
    return tick_one + number - 1


def _stop_pulse_trial(rng, rate, oversample=None, two_stop=None, shape_list=None):
    """Frames on the tick grid (each bit edge ``lag`` clocks before its first
    tick sample) at the named rate, each carrying one of STOP_PULSE_SHAPES,
    back to back or with idle bits between them; a frame with a stop pulse
    always starts on a clean line, so its samples are where the spec's
    tables put them. ``shape_list``: every shape of it in that order (with
    clean frames put in where a start is not clean), else random shapes.
    Returns (oversample, pending copies, rx_i transitions, end cycle, ticks,
    plan): per frame a dict with the shape, the fields expected from the
    bits sent, and, for a clean start, the tick indices of its first and
    its last stop sample."""
    from model.ot_types import ChCfg
    if oversample is None:
        oversample = 8 if rng.random() < 0.8 else 16
    baud_inc = STOP_PULSE_RATES[rate]
    cfg = ChCfg(enable=1, data_bits=rng.randint(5, 9), parity=rng.randint(0, 2),
                two_stop=rng.randint(0, 1) if two_stop is None else two_stop,
                trig_framing_en=1, trig_break_en=1, baud_inc=baud_inc)
    adopt = rng.randint(0, 5)
    pend = [(adopt, cfg)]
    period = (1 << STOP_PULSE_ACC_W) / baud_inc
    queue = list(shape_list) if shape_list is not None else None
    # a clean frame may have to precede each listed one
    count = 2 * len(queue) if queue is not None else rng.randint(3, 6)
    has_parity = cfg.parity != PAR_NONE
    stop1 = 1 + cfg.data_bits + has_parity          # bit position of the first stop
    last_stop = stop1 + cfg.two_stop
    horizon_ticks = count * (last_stop + 6) * oversample + 8 * oversample
    ticks = tick_cycles([(adopt + 1, baud_inc)], int(horizon_ticks * period) + adopt + 8,
                        STOP_PULSE_ACC_W)
    shapes = [shape for shape in STOP_PULSE_SHAPES
              if (cfg.two_stop or "stop2" not in shape)
              and (oversample == 8 and not cfg.two_stop or shape != "vote_high_line_low")]
    levels, plan = [], []
    pos, clean = 3 * oversample, True
    for _ in range(count):
        if queue is not None and not queue:
            break
        if not clean:
            shape = "clean"
        elif queue is not None:
            shape = queue.pop(0)
        else:
            shape = rng.choice(shapes)
        data = rng.getrandbits(cfg.data_bits)
        if shape in ("low_on_stop1_zero", "high_on_stop1_break"):
            data = 0
        bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
        if has_parity:
            odd = cfg.parity == PAR_ODD
            bits.append((bin(data).count("1") + odd) % 2)
            if shape == "high_on_stop1_break":
                bits[-1] = 0            # a break has its parity bit 0 too
        stops = [1] * (1 + cfg.two_stop)
        if shape in ("high_on_stop1_framing", "high_on_stop1_break"):
            stops = [0] * len(stops)
            if shape == "high_on_stop1_framing" and not any(bits[1:]):
                bits[1] = 1             # not a break
        elif shape == "high_on_stop2":
            stops[1] = 0
        elif shape == "vote_high_line_low":
            bits[-1] = 0                # a low bit before the stop bit
        bits += stops
        # The fields the receiver must give, from the bits sent (spec 4.3).
        sent_data = sum(bit << k for k, bit in enumerate(bits[1:1 + cfg.data_bits]))
        parity_bit = bits[stop1 - 1] if has_parity else 0
        brk = int(sent_data == 0 and parity_bit == 0 and bits[stop1] == 0)
        ones = bin(sent_data).count("1") + parity_bit
        parity_err = int(has_parity and ones % 2 != (cfg.parity == PAR_ODD) and not brk)
        framing_err = int(not brk and (bits[stop1] == 0 or bits[last_stop] == 0))
        lag = rng.randint(0, max(0, int(period) - 2))

        def edge(index):
            return max(ticks[index] - lag, ticks[index - 1] + 1)

        for position, level in enumerate(bits):
            if shape == "vote_high_line_low" and position == last_stop:
                level = 0               # low up to the votes' pattern
            levels.append((edge(pos + oversample * position), level))
        item = dict(shape=shape, want=(sent_data, parity_err, framing_err, brk), clean=clean,
                    first_low=pos, pulse=None)
        if clean:
            item["stop1_tick"] = _stop_sample_tick(ticks, pos, stop1, oversample)
            item["last_tick"] = item["stop1_tick"] + (0 if brk else oversample * cfg.two_stop)
        if shape.startswith(("low_on", "high_on")):
            which = 2 if shape.endswith("stop2") else 1
            sample = item["stop1_tick"] + oversample * (which - 1)
            level = 1 - bits[stop1 + which - 1]
            levels += [(ticks[sample - 2], level), (ticks[sample] + 1, 1 - level)]
            item["pulse"] = (which, sample, level)
        elif shape == "vote_high_line_low":
            # the votes are the sample's tick and the four before it
            sample = item["last_tick"]
            levels += [(edge(sample - 3), 1), (edge(sample - 1), 0), (edge(sample), 1)]
        plan.append(item)
        after = pos + oversample * len(bits)
        # A pulse on the last stop bit, and whether its sample is the bit's
        # last tick (8x, a tick in the HUNT->START cycle): then the next bit
        # must not start with the pulse's level, which would join it.
        on_last = item["pulse"] is not None and item["pulse"][0] == 1 + cfg.two_stop
        tight = on_last and item["pulse"][1] == after - 1
        if bits[-1] == 0:
            # the low stop bit goes on for up to a bit more, then two to
            # three idle bits (BREAK_WAIT needs a bit time high)
            low_more = rng.randint(1 if tight else 0, oversample)
            levels.append((edge(after + low_more), 1))
            pos, clean = after + low_more + oversample * rng.randint(2, 3), True
        else:
            idle = rng.choice([0, 0, 1, 2]) if shape != "vote_high_line_low" else 2
            idle = max(idle, int(tight))
            # a low pulse at the end of the last stop bit, straight into the
            # next start bit, leaves that start on an unclean line
            pos, clean = after + oversample * idle, idle > 0 or not on_last
    end = ticks[pos] + 2
    levels = normalize(levels)
    return oversample, pend, [(c - 1, level) for c, level in levels], end, ticks, plan


def _stop_pulse_check(count_fast=150):
    """Target 3 on the stop samples (spec 4.3): on stop-pulse streams
    (_stop_pulse_trial) at each of STOP_PULSE_RATES, the event model against
    the per-clock simulation, every frame as sent (the pulse changes no stop
    sample: no framing error, no break, no frame lost or added), every
    pulse's stop sample settled by the next clock sample in the decision
    cycle at 8x, and for frames on a clean line the first stop sample tick,
    the stop strobe (the tick at 16x, the cycle after it at 8x) and the
    completion (the strobe, or the second stop's decision cycle) where the
    spec's tables put them. Must exercise every shape at every rate at 8x,
    pulses under 2P clocks at every rate, a tick in an 8x strobe cycle that
    goes to STOP2, and a last stop sample 1 on a low filtered line. At the
    slowest rate, whose streams are long, three streams: every shape in
    turn at 8x with one stop bit and with two, and a random one at 16x.
    Returns the counts."""
    import random
    from collections import Counter
    cover = Counter()
    for rate in STOP_PULSE_RATES:
        rng = random.Random(f"rx-model-self-check-stop-pulse-{rate}")
        if rate == "p54.254":
            runs = [dict(oversample=8, two_stop=stops, shape_list=[
                shape for shape in STOP_PULSE_SHAPES
                if ("stop2" in shape) <= stops and (shape == "vote_high_line_low") <= (not stops)])
                for stops in (0, 1)] + [dict(oversample=16)]
        else:
            runs = [{}] * count_fast
        for trial, how in enumerate(runs):
            oversample, pend, transitions, end, ticks, plan = _stop_pulse_trial(rng, rate, **how)
            label = f"stop pulse {rate} {trial}"
            model = RxModel(oversample, STOP_PULSE_ACC_W)
            for item in pend:
                model.set_cfg(*item)
            trace, frames = _compare(label, model, pend, transitions, end, oversample,
                                     lambda c: 3 + 2 * c)
            got = [(f.data, f.parity_err, f.framing_err, f.brk) for f in frames]
            assert got == [item["want"] for item in plan], (label, plan, got)
            late = 1 if oversample == 8 else 0
            two_stop = pend[0][1].two_stop
            want_late, want_low_line = [], []
            for item, frame in zip(plan, frames):
                cover[f"{item['shape']}_os{oversample}_{rate}"] += 1
                if not item["clean"]:
                    continue
                stop_tick = ticks[item["stop1_tick"]]
                assert frame.stop_tick_cycle == stop_tick, (label, frame, item)
                assert frame.strobe_cycle == stop_tick + late, (label, frame, item)
                assert frame.done_cycle == ticks[item["last_tick"]] + late, (label, frame, item)
                if late and two_stop and not frame.brk and ticks[item["stop1_tick"] + 1] \
                        == stop_tick + 1:
                    cover[f"tick_in_strobe_to_stop2_{rate}"] += 1
                if item["shape"] == "vote_high_line_low":
                    want_low_line.append(ticks[item["last_tick"]] + 1)
                if item["pulse"] is not None:
                    which, sample, level = item["pulse"]
                    if late:
                        want_late.append((ticks[sample] + 1, which, level, 1 - level))
                    if ticks[sample] - ticks[sample - 2] < 2 * (1 << STOP_PULSE_ACC_W) \
                            / STOP_PULSE_RATES[rate]:
                        cover[f"under_2p_os{oversample}_{rate}"] += 1
            assert model.late_stops == want_late, (label, model.late_stops, want_late)
            assert model.stop_high_line_low == want_low_line, (
                label, model.stop_high_line_low, want_low_line)
            cover["stop_high_line_low"] += len(want_low_line)
    wanted = [f"{shape}_os8_{rate}" for shape in STOP_PULSE_SHAPES
              for rate in STOP_PULSE_RATES] + [
        f"under_2p_os8_{rate}" for rate in STOP_PULSE_RATES] + [
        "under_2p_os16_p3.3", "tick_in_strobe_to_stop2_p1.7", "stop_high_line_low"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"stop-pulse cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


# What a frame of the back-to-back pulse streams carries (spec 4.3, 4.4): one
# pulse of the other level on three tick samples inside one bit, from the
# clock of the first to the clock of the third, with the next frame right
# behind or one idle bit later. At 8x (bit indices 0..7, the sample on index
# 6 for a frame placed for its raw start edge): on the last stop bit ending
# on its sample tick, so that the next start edge follows under two tick
# samples of high line; on the last stop bit ending one to three ticks
# before it; on the first of two stop bits; on a data or parity bit; or
# nothing. At 16x (indices 0..15, the sample on index 10 or, after a pulse
# that left the filter's count short, 9): on the last stop bit ending on
# index 14, one tick sample before the next start edge; on the last stop
# bit ending on index 10; on a data or parity bit; or nothing.
BACK_TO_BACK_SHAPES = {
    8: ("last_stop_on_tick", "last_stop_early", "first_stop", "data", "none"),
    16: ("last_stop_end", "last_stop_on_tick", "data", "none"),
}
BACK_TO_BACK_WEIGHTS = {8: (4, 2, 1, 3, 1), 16: (3, 1, 2, 1)}


def _back_to_back_trial(rng, rate, oversample, two_stop=None, data_bits=None, parity=None,
                        shape_list=None):
    """Frames on the tick grid (each bit edge ``lag`` clocks before its first
    tick sample) at the named rate of STOP_PULSE_RATES, all sent good, each
    with one of BACK_TO_BACK_SHAPES, mostly back to back. ``shape_list``:
    those shapes in that order, back to back, else three to six random ones.
    Returns (pending copies, rx_i transitions, end cycle, ticks, plan): per
    frame a dict with the shape, the fields expected, the tick index of its
    first low tick sample, the cycle in which sync_i falls for its start
    bit, the cycle in which it falls for its pulse (or None), whether the
    previous frame's pulse lies on its last stop bit right before it, its
    bits and the clocks ``lag`` by which each bit edge leads its first tick
    sample (0: on that tick's clock, unless the tick before is the clock
    before it)."""
    from model.ot_types import ChCfg
    baud_inc = STOP_PULSE_RATES[rate]
    cfg = ChCfg(enable=1, trig_framing_en=1, trig_break_en=1, baud_inc=baud_inc,
                data_bits=rng.randint(5, 9) if data_bits is None else data_bits,
                parity=rng.randint(0, 2) if parity is None else parity,
                two_stop=rng.randint(0, 1) if two_stop is None else two_stop)
    if oversample == 16 or not cfg.two_stop:
        assert shape_list is None or "first_stop" not in shape_list
    adopt = rng.randint(0, 5)
    pend = [(adopt, cfg)]
    period = (1 << STOP_PULSE_ACC_W) / baud_inc
    shapes = list(shape_list) if shape_list is not None else [
        rng.choices(BACK_TO_BACK_SHAPES[oversample], BACK_TO_BACK_WEIGHTS[oversample])[0]
        for _ in range(rng.randint(3, 6))]
    if not cfg.two_stop:
        shapes = [shape if shape != "first_stop" else "data" for shape in shapes]
    has_parity = cfg.parity != PAR_NONE
    stop1 = 1 + cfg.data_bits + has_parity
    last_stop = stop1 + cfg.two_stop
    ticks = tick_cycles([(adopt + 1, baud_inc)],
                        int(((len(shapes) + 1) * (last_stop + 2) + 6) * oversample * period)
                        + adopt + 8, STOP_PULSE_ACC_W)
    sample_index = 6 if oversample == 8 else 10
    levels, plan = [], []
    pos, behind_pulse = 3 * oversample, False
    for shape in shapes:
        data = 0 if rng.random() < 0.2 else rng.getrandbits(cfg.data_bits)
        bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
        if has_parity:
            bits.append((bin(data).count("1") + (cfg.parity == PAR_ODD)) % 2)
        bits += [1] * (1 + cfg.two_stop)
        lag = rng.randint(0, max(0, int(period) - 2))

        def edge(index):
            return max(ticks[index] - lag, ticks[index - 1] + 1)

        for position, level in enumerate(bits):
            levels.append((edge(pos + oversample * position), level))
        # the pulse: its bit position and the bit index of its last tick sample
        pulse = {"last_stop_on_tick": (last_stop, sample_index),
                 "last_stop_early": (last_stop, rng.randint(3, 5)),
                 "last_stop_end": (last_stop, 14),
                 "first_stop": (stop1, rng.randint(3, 6)),
                 "data": (rng.randint(1, stop1 - 1), rng.randint(3, oversample - 2)),
                 "none": None}[shape]
        item = dict(shape=shape, want=(data, 0, 0, 0), first_low=pos, start_edge=edge(pos),
                    pulse_fall=None, pulse=pulse, behind_pulse=behind_pulse, bits=bits, lag=lag)
        if pulse is not None:
            position, last = pulse
            end_tick = pos + oversample * position + last
            level = 1 - bits[position]
            levels += [(ticks[end_tick - 2], level), (ticks[end_tick] + 1, 1 - level)]
            if level == 0:
                item["pulse_fall"] = ticks[end_tick - 2]
        plan.append(item)
        idle = 0 if shape_list is not None or rng.random() < 0.8 else 1
        behind_pulse = idle == 0 and pulse is not None and pulse[0] == last_stop
        pos += oversample * (len(bits) + idle)
    end = ticks[pos + 2 * oversample]
    levels = normalize(levels)
    return pend, [(c - 1, level) for c, level in levels], end, ticks, plan


# A stream of one channel at 8x, ACC_W 32, 8N1, bits of 434 clocks (115,200
# baud), with a low pulse of 109 samples over exactly the three tick samples
# 10364, 10418, 10472 that end at 0xFF's first stop sample tick, 0x7E right
# behind it, and a second such pulse in 0x7E's stop bit with 0xA5 right
# behind: cycles are clock edges after reset release, rx_i sample e applied
# before edge e (sync_i in cycle m is sample m-1), the configuration adopted
# in cycle 0, frames by first low sample.
LOCK_STREAM_INC = 79_164_797
LOCK_STREAM_BIT = 434
LOCK_STREAM_FRAMES = ((1879, 0x11), (6219, 0xFF), (10559, 0x7E), (14899, 0xA5))
LOCK_STREAM_PULSES = ((10363, 10471), (14541, 14649))
LOCK_STREAM_STOP_TICKS = (10364, 10418, 10472)


def _high_run_passes(ticks, rise, fall):
    """Spec 4.4: a high run of sync from cycle ``rise`` to ``fall - 1``
    clears the edge lock when it holds three tick samples and one clock
    more, before the first of them or after the third."""
    first = bisect_right(ticks, rise - 1)
    inside = ticks[first:first + 3]
    if len(inside) < 3 or inside[2] > fall - 1:
        return False
    return rise < inside[0] or inside[2] < fall - 1


def _start_edges(sync_transitions, ticks, set_cycles=()):
    """The falling edges of sync that load the edge register (spec 4.4) on a
    channel enabled from before the first of them: a falling edge loads
    while the lock is clear, a load sets the lock, and a high run that
    passes (_high_run_passes) clears it; so does an 8x set cycle
    (``set_cycles``, spec 4.3 STOP1), and a falling edge in a set cycle
    loads whatever the lock."""
    loads, lock, rise = [], False, 0
    sets, set_index = sorted(set_cycles), 0
    for cycle, level in normalize(sync_transitions):
        while set_index < len(sets) and sets[set_index] < cycle:
            lock = False
            set_index += 1
        if level == 1:
            rise = cycle
            continue
        if lock and _high_run_passes(ticks, rise, cycle):
            lock = False
        if set_index < len(sets) and sets[set_index] == cycle:
            lock = False
        if not lock:
            loads.append(cycle)
            lock = True
    return loads


def _lock_stream_check():
    """The stream above: the event model against the per-clock simulation,
    the three ticks where the stream puts them, 0xFF's first stop sample on
    the last of them. The edge lock clears only on a high run the filter
    passes (spec 4.4), and the high run between the pulse and 0x7E's start
    edge is under two tick samples: 0x7E's timestamp is the pulse's edge
    (the cycle after its first low sample, ts = cycle), every other frame's
    its own start edge. The lead of every start is that of spec 4.3's
    placement table (_lead_oracle), every frame placed for its own first
    low tick sample (0x7E's start edge before 0xFF's last stop sample tick
    S with the line high on the tick after S: the samples follow the next
    edge, 0x7E's own) and its first stop sample tick where the sampling
    table puts it for that lead. Every frame as sent, 0x7E with a pulse in
    the frame before it and in itself too. Returns the frames' (data,
    parity_err, framing_err, brk, timestamp) list."""
    from model.ot_types import ChCfg
    cfg = ChCfg(enable=1, baud_inc=LOCK_STREAM_INC, trig_framing_en=1, trig_break_en=1)
    pend = [(0, cfg)]
    transitions = []
    for first_low, data in LOCK_STREAM_FRAMES:
        bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
        transitions += [(first_low + LOCK_STREAM_BIT * k, level) for k, level in enumerate(bits)]
    for low_from, low_to in LOCK_STREAM_PULSES:
        transitions += [(low_from, 0), (low_to + 1, 1)]
    end = LOCK_STREAM_FRAMES[-1][0] + 12 * LOCK_STREAM_BIT
    model = RxModel(8, STOP_PULSE_ACC_W)
    for item in pend:
        model.set_cfg(*item)
    trace, frames = _compare("lock stream", model, pend, transitions, end, 8, lambda c: c)
    ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
    assert set(LOCK_STREAM_STOP_TICKS) <= set(ticks), "the stream's ticks moved"
    assert len(frames) == len(LOCK_STREAM_FRAMES), ("lock stream", frames)
    edges = [first_low + 1 for first_low, _ in LOCK_STREAM_FRAMES]
    edges[2] = LOCK_STREAM_PULSES[0][0] + 1
    assert edges == [max(c for c in _start_edges([(c + 1, level) for c, level in transitions],
                                                  ticks) if c <= first_low + 1)
                     for first_low, _ in LOCK_STREAM_FRAMES], "the stream's edges moved"
    assert [(f.edge_cycle, f.ts) for f in frames] == [(c, c) for c in edges], (
        "lock stream", frames)
    for frame, (_, data) in zip(frames, LOCK_STREAM_FRAMES):
        got = (frame.data, frame.parity_err, frame.framing_err, frame.brk)
        assert got == (data, 0, 0, 0), ("lock stream", frame)
    assert model.starts == _lead_oracle(trace), ("lock stream", model.starts)
    placements = _start_placements(trace)
    for frame, (first_low, _) in zip(frames, LOCK_STREAM_FRAMES):
        place = placements[frame.place_cycle]
        assert place["placed"] == bisect_right(ticks, first_low), ("lock stream", frame, place)
        lead = place["est"] - FILTER_DELAY
        assert frame.stop_tick_cycle == ticks[_sample_tick_index(
            ticks, frame.place_cycle, lead, 9)], ("lock stream", frame)
    assert frames[1].stop_tick_cycle == LOCK_STREAM_STOP_TICKS[-1]
    return [(f.data, f.parity_err, f.framing_err, f.brk, f.ts) for f in frames]


def _back_to_back_check(count_fast=100):
    """Back-to-back pulse streams (_back_to_back_trial) at 115,200 baud (a
    tick period of 54.254 clocks, two listed streams at 8x and one random
    at 16x) and at a tick period of 3.3 clocks (random, 8x and 16x), and
    the stream of _lock_stream_check: the event model against the per-clock
    simulation. Every frame's timestamp is the last falling edge at or
    before its start edge that loads the edge register (_start_edges, spec
    4.4): the pulse's edge for a frame behind a low pulse on the last stop
    bit with no passing high run between them, its own start edge
    otherwise. At 8x the lead of every start is that of spec 4.3's
    placement table (_lead_oracle), and every frame is placed for its own
    first low tick sample: a pulse on the last stop bit of these streams
    ends on S or before it, with the line high on the tick after S, so the
    samples of the frame behind follow the next edge, its own. Its first
    stop sample tick, stop strobe and completion are where the sampling
    table puts them for that lead. Every frame as sent (target 3), a frame
    with a pulse of its own right behind a frame whose pulse lies on its
    last stop bit too. Must exercise every shape at both rates at 8x, a
    second pulse in a frame behind a stop pulse on its data and its stop
    bits, frames on the pulse's edge at both rates at 8x and at 16x, and
    the leads -1 and 0 behind a pulse. Returns the counts."""
    import random
    from collections import Counter
    cover = Counter()
    cover["lock_stream_frames"] = len(_lock_stream_check())
    runs = {"p54.254": [
        dict(oversample=8, two_stop=0, data_bits=8, parity=0, shape_list=[
            "last_stop_on_tick", "last_stop_on_tick", "data", "last_stop_on_tick",
            "last_stop_early", "last_stop_on_tick", "none"]),
        dict(oversample=8, two_stop=1, data_bits=7, parity=1, shape_list=[
            "first_stop", "last_stop_on_tick", "last_stop_on_tick", "data", "last_stop_early",
            "none"]),
        dict(oversample=16)],
        "p3.3": [dict(oversample=8 if k % 5 else 16) for k in range(count_fast)]}
    for rate, how_list in runs.items():
        rng = random.Random(f"rx-model-self-check-back-to-back-{rate}")
        for trial, how in enumerate(how_list):
            oversample = how["oversample"]
            pend, transitions, end, ticks, plan = _back_to_back_trial(rng, rate, **how)
            label = f"back to back {rate} {trial}"
            model = RxModel(oversample, STOP_PULSE_ACC_W)
            for item in pend:
                model.set_cfg(*item)
            trace, frames = _compare(label, model, pend, transitions, end, oversample,
                                     lambda c: 3 + 2 * c)
            assert len(frames) == len(plan), (label, plan, frames)
            cfg = pend[0][1]
            stop1 = 1 + cfg.data_bits + (cfg.parity != PAR_NONE)
            last_stop = stop1 + cfg.two_stop
            lead_of = dict(model.starts)
            if oversample == 8:
                assert model.starts == _lead_oracle(trace), (label, model.starts)
                placements = _start_placements(trace)
            loads = _start_edges([(c + 1, level) for c, level in transitions], ticks)
            for item, frame in zip(plan, frames):
                cover[f"{item['shape']}_os{oversample}_{rate}"] += 1
                behind = item["behind_pulse"]
                got = (frame.data, frame.parity_err, frame.framing_err, frame.brk)
                assert got == item["want"], (label, item, frame)
                if behind and item["pulse"] is not None:
                    cover[f"pulse_behind_stop_pulse_os{oversample}"] += 1
                edge_cycle = max(c for c in loads if c <= item["start_edge"])
                own_edge = edge_cycle == item["start_edge"]
                assert own_edge or behind, (label, item, frame)
                assert frame.edge_cycle == edge_cycle, (label, item, frame)
                assert frame.ts == (3 + 2 * edge_cycle) % (1 << TS_W), (label, item, frame)
                if not own_edge:
                    cover[f"edge_from_pulse_os{oversample}_{rate}"] += 1
                if oversample == 8:
                    place = placements[frame.place_cycle]
                    assert place["placed"] == item["first_low"], (label, item, frame, place)
                    lead = place["est"] - FILTER_DELAY
                    stop_tick = ticks[_sample_tick_index(ticks, frame.place_cycle, lead, stop1)]
                    assert frame.stop_tick_cycle == stop_tick, (label, item, frame)
                    assert frame.strobe_cycle == stop_tick + 1, (label, item, frame)
                    done = stop_tick if frame.brk else ticks[_sample_tick_index(
                        ticks, frame.place_cycle, lead, last_stop)]
                    assert frame.done_cycle == done + 1, (label, item, frame)
                    if behind:
                        lead = lead_of[frame.place_cycle]
                        cover[f"behind_lead_{lead}".replace("-", "minus")] += 1
                        if item["pulse"] is not None:
                            where = "stop" if item["pulse"][0] >= stop1 else "data"
                            cover[f"second_pulse_on_{where}_{rate}"] += 1
    wanted = [f"{shape}_os8_{rate}" for shape in BACK_TO_BACK_SHAPES[8]
              for rate in ("p54.254", "p3.3")] + [
        f"{shape}_os16_p3.3" for shape in BACK_TO_BACK_SHAPES[16]] + [
        f"second_pulse_on_{where}_{rate}" for where in ("stop", "data")
        for rate in ("p54.254", "p3.3")] + [
        "edge_from_pulse_os8_p54.254", "edge_from_pulse_os8_p3.3", "edge_from_pulse_os16_p3.3",
        "behind_lead_minus1", "behind_lead_0"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"back-to-back cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


# Tick periods of the next-edge streams, all at ACC_W 32: two clocks (the
# shortest for which spec 4.3's margins are stated) and 3.3 clocks, with
# every clock phase of every pulse, and 115,200 baud (54.254 clocks), with
# the phases at the ends and the middle of each tick interval.
NEXT_EDGE_RATES = {"p2": 1 << 31, "p3.3": STOP_PULSE_RATES["p3.3"],
                   "p54.254": STOP_PULSE_RATES["p54.254"]}
# Cases drawn at 115,200 baud per group (a frame is 4,340 clocks there).
NEXT_EDGE_SLOW_CASES = 14
# What the frame right behind a low stop-bit pulse carries: nothing, a low
# pulse in a high bit (data, parity or its stop bit), a high pulse in a low
# data or parity bit, or a high pulse early in its start bit.
OWN_PULSES = ("none", "low_in_high_bit", "high_in_low_bit", "high_in_start")
# The groups of cases: a low pulse in a stop bit with the next frame right
# behind, a high pulse early in the start bit of a frame on a clean line,
# and a low pulse on an idle line just before a start edge.
NEXT_EDGE_GROUPS = ("stop_pulse", "start_pulse", "idle_pulse")
# Cases per stream: each stream is one comparison of the two models.
NEXT_EDGE_CASES_PER_STREAM = 12


def _pulse_at(ticks, first, count, fall_back, rise_on, longest):
    """A pulse of sync on exactly the ``count`` tick samples from index
    ``first`` on (count 0: on none, between ticks first-1 and first): it
    begins ``fall_back`` clocks before the clock of tick ``first`` and ends
    ``rise_on`` clocks after the clock of its last tick sample (count 0:
    after its beginning). Returns (begin, end), the first cycle of the
    pulse's level and the first after it, or None where those offsets
    would take in a tick sample more or one less, or give more than
    ``longest`` clock samples (ceil(2P): a pulse under two ticks, spec 4.2)."""
    begin = ticks[first] - fall_back
    if begin <= ticks[first - 1]:
        return None
    if count:
        last = first + count - 1
        end = ticks[last] + rise_on
        if end > ticks[last + 1]:
            return None
    else:
        end = begin + rise_on
        if fall_back < 1 or end > ticks[first]:
            return None
    return (begin, end) if 0 < end - begin <= longest else None


def _next_edge_offsets(period):
    """Clock offsets of a pulse's beginning before a tick, of its end after
    one, and of a bit edge before its first tick sample: every one up to a
    tick interval at short tick periods, else those at the ends and the
    middle of it."""
    gap = -(-(1 << STOP_PULSE_ACC_W) // round((1 << STOP_PULSE_ACC_W) / period))
    if period < 8:
        return range(gap + 1), range(1, gap + 2), range(gap)
    middle = gap // 2
    return (0, 1, middle, gap - 1), (1, 2, middle, gap), (0, 1, gap - 1)


def _sample_tick_index(ticks, start_cycle, lead, position):
    """Index in ``ticks`` of the 8x sample tick of bit ``position`` (0 the
    start bit) of a frame placed in cycle ``start_cycle`` (its HUNT->START
    cycle, or the adoption cycle that deferred it) with ``lead``, by spec
    4.3's sampling table: tick 4 + 8 * position - lead, tick 1 the first
    tick after that cycle."""
    return bisect_right(ticks, start_cycle) + 3 + 8 * position - lead


class _GridStream:
    """What the self-check's streams on a phase accumulator's tick grid
    share: a frame's bits from its data and format, a bit edge on the grid,
    and the stimulus of the stream (``levels`` of sync, ``adopt``, ``cfg``,
    ``ticks``, ``pos``)."""

    def bits_of(self, data):
        bits = [0] + [(data >> k) & 1 for k in range(8)]
        if self.cfg.parity != PAR_NONE:
            bits.append((bin(data).count("1") + (self.cfg.parity == PAR_ODD)) % 2)
        return bits + [1] * (1 + self.cfg.two_stop)

    def edge(self, index, lag):
        """A bit edge ``lag`` clocks before tick ``index``, after the tick before it."""
        return max(self.ticks[index] - lag, self.ticks[index - 1] + 1)

    def stimulus(self):
        """(pending copies, rx_i transitions, end cycle)."""
        levels = normalize(self.levels)
        end = self.ticks[self.pos + 24]
        return [(self.adopt, self.cfg)], [(c - 1, level) for c, level in levels], end


class _NextEdgeStream(_GridStream):
    """One stream of the next-edge check: 8N1 or 8E1 frames on the tick
    grid of a rate of NEXT_EDGE_RATES, their bit edges ``lag`` clocks before
    their first tick samples, with pulses under two ticks (_pulse_at). Cases
    are placed one after the other behind two idle bits; ``levels`` holds
    sync, ``plan`` one dict per frame."""

    def __init__(self, rng, rate, parity, cases):
        from model.ot_types import ChCfg
        self.rng = rng
        self.rate = rate
        self.period = (1 << STOP_PULSE_ACC_W) / NEXT_EDGE_RATES[rate]
        self.longest = -(-2 * (1 << STOP_PULSE_ACC_W) // NEXT_EDGE_RATES[rate])
        self.cfg = ChCfg(enable=1, data_bits=8, parity=parity, trig_framing_en=1,
                         trig_break_en=1, baud_inc=NEXT_EDGE_RATES[rate])
        self.adopt = rng.randint(0, 5)
        self.stop1 = 9 + (parity != PAR_NONE)
        # room for every case, two frames and two idle bits each, and retries
        horizon = (cases + 2) * (2 * self.stop1 + 6) * 8 + 64
        self.ticks = tick_cycles([(self.adopt + 1, self.cfg.baud_inc)],
                                 int(horizon * self.period) + self.adopt + 8,
                                 STOP_PULSE_ACC_W)
        self.levels, self.plan = [], []
        self.pos, self.cases = 3 * 8, 0



    def own_pulse(self, kind, first_low, lag, bits):
        """A pulse of ``kind`` (OWN_PULSES) in the frame whose first low tick
        sample is ``first_low``, at a random place and phase: inside one bit
        of the other level, its tick samples among that bit's samples 1..7
        (the bit's level on sample 0, and on a clock before the next bit's
        edge); for a start-bit pulse among samples 0..3 with the line low on
        a clock before it. Returns (position, covered sample indices, begin,
        end) or None where no draw fits."""
        fall_backs, rise_ons, _ = _next_edge_offsets(self.period)
        if kind == "high_in_start":
            places = [0]
        elif kind == "low_in_high_bit":
            places = [m for m in range(1, len(bits)) if bits[m] == 1]
        else:
            places = [m for m in range(1, self.stop1) if bits[m] == 0]
        for _ in range(60):
            position = self.rng.choice(places)
            count = self.rng.randint(0, 3)
            if kind == "high_in_start":
                first = self.rng.randint(0, 3)
            else:
                first = self.rng.randint(1, 8 - max(count, 1))
            base = first_low + 8 * position
            pulse = _pulse_at(self.ticks, base + first, count, self.rng.choice(fall_backs),
                              self.rng.choice(rise_ons), self.longest)
            if pulse is None:
                continue
            begin, end = pulse
            if begin <= self.edge(base, lag) or end >= self.edge(base + 8, lag):
                continue
            return position, list(range(first, first + count)), begin, end
        return None

    def put_frame(self, first_low, lag, data, pulses, **facts):
        """One frame from tick ``first_low`` with its pulses [(level,
        begin, end)]; its plan dict takes ``facts``."""
        bits = self.bits_of(data)
        for position, level in enumerate(bits):
            self.levels.append((self.edge(first_low + 8 * position, lag), level))
        for level, begin, end in pulses:
            self.levels += [(begin, level), (end, 1 - level)]
        self.plan.append(dict(first_low=first_low, lag=lag, data=data, bits=bits,
                              start_edge=self.edge(first_low, lag), **facts))

    def data_byte(self):
        """A byte with both levels among its data bits."""
        return self.rng.randint(1, 0xFE)

    def stop_pulse_case(self, spec, kind):
        """A frame whose stop bit carries a low pulse on ``count`` tick
        samples that end ``high`` tick samples before the next frame's first
        low one (spec: count, high, the pulse's fall and rise offsets, the
        next frame's lag), the next frame right behind with a pulse of
        ``kind`` of its own; only where the edge lock keeps the high run
        from the pulse to that frame's start edge (spec 4.4), so that the
        pulse's edge is its start edge. Tried behind up to eight more idle
        ticks; returns whether it was placed."""
        count, high, fall_back, rise_on, lag = spec
        for idle in range(8):
            first_low = self.pos + 16 + idle
            lag_first = self.rng.choice(_next_edge_offsets(self.period)[2])
            data = self.data_byte()
            while self.bits_of(data)[self.stop1 - 1] == 0:
                data = self.data_byte()
            behind = first_low + 8 * (self.stop1 + 1)
            first = behind - high - count if count else behind - high
            pulse = _pulse_at(self.ticks, first, count, fall_back, rise_on, self.longest)
            start_edge = self.ticks[behind] - lag
            if pulse is None or start_edge <= self.ticks[behind - 1] or pulse[1] >= start_edge:
                continue
            if _high_run_passes(self.ticks, pulse[1], start_edge):
                continue
            data_behind = self.data_byte()
            own = None if kind == "none" else self.own_pulse(
                kind, behind, lag, self.bits_of(data_behind))
            self.put_frame(first_low, lag_first, data, [(0, *pulse)], group="stop_pulse",
                           spec=spec, kind="first", own=None)
            pulses = []
            if own is not None:
                position, covered, begin, end = own
                pulses.append((1 - self.bits_of(data_behind)[position], begin, end))
            self.put_frame(behind, lag, data_behind, pulses, group="stop_pulse", spec=spec,
                           kind=kind if own is not None else "none", own=own,
                           pulse_fall=pulse[0])
            self.pos = behind + 8 * (self.stop1 + 1)
            self.cases += 1
            return True
        return False

    def start_pulse_case(self, spec):
        """A frame on a clean line whose start bit holds a high pulse on
        ``count`` tick samples from its sample ``first`` on (spec: count,
        first, the pulse's beginning and end offsets, the frame's lag), with
        the line low on a clock before the pulse. Tried behind up to eight
        more idle ticks; returns whether it was placed."""
        count, first, fall_back, rise_on, lag = spec
        for idle in range(8):
            first_low = self.pos + 16 + idle
            start_edge = self.ticks[first_low] - lag
            pulse = _pulse_at(self.ticks, first_low + first, count, fall_back, rise_on,
                              self.longest)
            if start_edge <= self.ticks[first_low - 1] or pulse is None \
                    or pulse[0] <= start_edge:
                continue
            self.put_frame(first_low, lag, self.data_byte(), [(1, *pulse)],
                           group="start_pulse", spec=spec, kind="high_in_start",
                           own=(0, list(range(first, first + count)), *pulse))
            self.pos = first_low + 8 * (self.stop1 + 1)
            self.cases += 1
            return True
        return False

    def idle_pulse_case(self, spec):
        """A frame two idle bits or more after the last one, with a low
        pulse on the idle line on ``count`` tick samples that end ``high``
        tick samples before the frame's first low one (spec: count, high,
        the pulse's fall and rise offsets, the frame's lag). The pulse's
        edge is the frame's start edge where the edge lock keeps the high
        run after it (``kept``), else the frame's own. Tried behind up to
        eight more idle ticks; returns whether it was placed."""
        count, high, fall_back, rise_on, lag = spec
        for idle in range(8):
            first_low = self.pos + 16 + idle
            first = first_low - high - count if count else first_low - high
            pulse = _pulse_at(self.ticks, first, count, fall_back, rise_on, self.longest)
            start_edge = self.ticks[first_low] - lag
            if pulse is None or start_edge <= self.ticks[first_low - 1] or pulse[1] >= start_edge:
                continue
            kept = not _high_run_passes(self.ticks, pulse[1], start_edge)
            self.put_frame(first_low, lag, self.data_byte(), [(0, *pulse)], group="idle_pulse",
                           spec=spec, kind="idle_pulse", own=None, pulse_fall=pulse[0],
                           kept=kept)
            self.pos = first_low + 8 * (self.stop1 + 1)
            self.cases += 1
            return True
        return False



def _next_edge_specs(rng, rate):
    """The cases of the next-edge check at ``rate``: {group: specs} as
    _NextEdgeStream takes them, every combination of the offsets of
    _next_edge_offsets at short tick periods, a draw of them at 115,200
    baud with these first: a stop pulse on the three tick samples that end
    at the first stop sample tick (spec 4.3's clean timing: sample 6 of the
    stop bit) and one on the three that end on the tick after it (S - 1 to
    S + 1), a start-bit pulse on the fourth and fifth low tick samples from
    the clock after the third, with the start edge on a tick's clock (the
    flip five ticks late), and an idle-line pulse on three tick samples
    right before the start edge."""
    period = (1 << STOP_PULSE_ACC_W) / NEXT_EDGE_RATES[rate]
    fall_backs, rise_ons, lags = _next_edge_offsets(period)
    stop = [(count, high, back, on, lag) for count in range(4) for high in range(4)
            for back in fall_backs for on in rise_ons for lag in lags]
    start = [(count, first, back, on, lag) for count in range(4) for first in range(4)
             for back in fall_backs for on in rise_ons for lag in lags]
    idle = list(stop)
    if period >= 8:
        draw = 4 * NEXT_EDGE_SLOW_CASES
        stop = [(3, 1, 0, 1, lags[1]), (3, 0, 0, 1, lags[1])] + rng.sample(stop, draw)
        start = [(2, 3, fall_backs[-1], 1, 0)] + rng.sample(start, draw)
        idle = [(3, 0, 0, 1, lags[1])] + rng.sample(idle, draw)
    return {"stop_pulse": stop, "start_pulse": start, "idle_pulse": idle}


def _next_edge_check():
    """Next-edge streams (_NextEdgeStream) at every rate of NEXT_EDGE_RATES,
    8N1 and 8E1: a frame whose stop bit holds a low pulse under two ticks
    that the edge lock keeps (every count of tick samples, ending before S,
    on S or on the tick after S, with every high run the lock keeps after
    it, at every phase of the offsets), the next frame right behind with no
    pulse, a low pulse in a high bit, a high pulse in a low bit, or a high
    pulse early in its start bit (one clock up to ceil(2P)); frames on a
    clean line with a high pulse early in the start bit, at every count,
    place and phase; and frames with a low pulse on the idle line just
    before their start edge. The event model against the per-clock
    simulation, the lead of every start against spec 4.3's placement table
    (_lead_oracle), no false start, every frame as sent (target 3). Every
    frame's timestamp is the last load of the edge register at or before
    its start edge (_start_edges, spec 4.4), its samples where the sampling
    table puts them for its lead, and its placement within spec 4.3's
    margins from its own first low tick sample (the offsets above). Must
    exercise every count 0..3 of the stop pulse's tick samples with every
    high run of 0..3 tick samples after it that the lock keeps at both short
    tick periods (at two clocks three tick samples span five clocks, over
    ceil(2P), and no tick interval holds a pulse and a high clock), every
    kind of pulse behind it at every rate, each row of the placement table
    behind it (the start edge before S with the line high on S or the tick
    after it, before S otherwise, on S, on the tick after S), starts whose
    samples follow the next edge (base below age) with the start edge
    before S and with it on S or the tick after it, est 5 after a start-bit
    pulse, the leads -2..0 behind a stop pulse, every placement the margins
    allow, and idle-line pulses whose edge the frame takes and ones whose
    high run frees the lock. Frames not as sent or placed outside the
    margins are findings (_finding) with their traces. Returns the
    counts."""
    import random
    from collections import Counter
    cover = Counter()
    for rate in NEXT_EDGE_RATES:
        rng = random.Random(f"rx-model-self-check-next-edge-{rate}")
        specs = _next_edge_specs(rng, rate)
        slow = (1 << STOP_PULSE_ACC_W) / NEXT_EDGE_RATES[rate] >= 8
        jobs = [(group, spec) for group in NEXT_EDGE_GROUPS for spec in specs[group]]
        placed_cases = Counter()
        stream, index, stream_count = None, 0, 0
        while index < len(jobs) or stream is not None:
            if stream is None:
                stream = _NextEdgeStream(rng, rate, (PAR_NONE, 1)[stream_count % 2],
                                         NEXT_EDGE_CASES_PER_STREAM)
                stream_count += 1
            if index < len(jobs) and stream.cases < NEXT_EDGE_CASES_PER_STREAM:
                group, spec = jobs[index]
                index += 1
                if slow and placed_cases[group] >= NEXT_EDGE_SLOW_CASES:
                    continue
                if group == "stop_pulse":
                    kind = OWN_PULSES[placed_cases[group] % len(OWN_PULSES)]
                    placed_cases[group] += stream.stop_pulse_case(spec, kind)
                elif group == "start_pulse":
                    placed_cases[group] += stream.start_pulse_case(spec)
                else:
                    placed_cases[group] += stream.idle_pulse_case(spec)
                continue
            if stream.plan:
                _next_edge_stream_check(stream, f"next edge {rate} {stream_count}", cover)
            stream = None
    # At two clocks a tick interval holds no pulse and high clock between
    # two ticks, and three tick samples span five clocks, over ceil(2P).
    wanted = [f"stop_c{count}_h{high}_{rate}" for rate in ("p2", "p3.3")
              for count in range(4) for high in range(4)
              if rate == "p3.3" and (count, high) != (3, 3)
              or rate == "p2" and count < 3 and (count, high) != (0, 0)] + [
        f"behind_{kind}_{rate}" for kind in OWN_PULSES for rate in NEXT_EDGE_RATES] + [
        f"{group}_{rate}" for group in ("start_pulse", "idle_pulse")
        for rate in NEXT_EDGE_RATES] + [
        f"behind_row_{row}" for row in ("before_s_high", "before_s", "on_s", "after_s")] + [
        f"behind_placed_{name}" for name in ("minus1", "0", "1", "2")] + [
        f"start_pulse_placed_{offset}" for offset in START_PULSE_OFFSETS] + [
        "behind_lead_minus2", "behind_lead_minus1", "behind_lead_0",
        "next_edge_before_s", "next_edge_near_s", "est_5_after_start_pulse",
        "idle_pulse_kept", "idle_pulse_freed"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"next-edge cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


def _next_edge_stream_check(stream, label, cover):
    """The checks of _next_edge_check on one stream; counts into ``cover``."""
    pend, transitions, end = stream.stimulus()
    ticks, stop1 = stream.ticks, stream.stop1
    model = RxModel(8, STOP_PULSE_ACC_W)
    for item in pend:
        model.set_cfg(*item)
    ts_of = lambda c: 5 + 3 * c  # noqa: E731  distinct value per cycle
    trace, frames = _compare(label, model, pend, transitions, end, 8, ts_of)
    assert model.starts == _lead_oracle(trace), (label, model.starts, _lead_oracle(trace))
    placements = _start_placements(trace)
    loads = _start_edges([(c + 1, level) for c, level in transitions], ticks)
    received = _frames_by_plan(stream.plan, frames, model)
    edges = [item["start_edge"] for item in stream.plan] + [NEVER]

    def report(index, what):
        texts = [_frame_trace(trace, placements, edges[back],
                              f"{stream.plan[back]['bits']} ({stream.plan[back]['kind']}, "
                              f"{stream.plan[back]['group']}, spec "
                              f"{stream.plan[back]['spec']})", frames, edges[back + 1])
                 for back in (index - 1, index) if back >= 0]
        _finding("next edge", f"{label}: frame {index} {what}; channel adopts baud_inc "
                 f"{stream.cfg.baud_inc} (ACC_W 32) in cycle {pend[0][0]}; cycles of sync "
                 f"(rx_i one cycle earlier)\n  " + "\n  ".join(texts))

    for index, (item, (got, false_starts)) in enumerate(zip(stream.plan, received)):
        if [(f.data, f.parity_err, f.framing_err, f.brk) for f in got] != [
                (item["data"], 0, 0, 0)] or false_starts:
            cover["not_as_sent"] += 1
            report(index, "not as sent")
            continue
        frame, = got
        where = (label, item, frame)
        first = item["first_low"]
        edge_cycle = max(c for c in loads if c <= item["start_edge"])
        assert frame.edge_cycle == edge_cycle and frame.ts == ts_of(edge_cycle), where
        place = placements[frame.place_cycle]
        lead = place["est"] - FILTER_DELAY
        assert frame.stop_tick_cycle == ticks[_sample_tick_index(
            ticks, frame.place_cycle, lead, stop1)], where
        offset = place["placed"] - first
        name = f"{offset}".replace("-", "minus")
        # cp_rx_next_edge: samples that follow the next edge (base below
        # age), with the start edge before S or on S or the tick after it;
        # and est 5
        follows_next = place["Y"] > place["A"]
        cover["est_5"] += place["est"] == EST_MAX
        if item["kind"] == "first":
            assert edge_cycle == item["start_edge"] and offset == 0, where
        elif item["group"] == "stop_pulse":
            count, high = item["spec"][:2]
            assert edge_cycle == item["pulse_fall"], where
            on_s = count == 3 and high == 0
            if on_s:
                allowed = BEHIND_PULSE_ON_S_OFFSETS
            elif item["kind"] == "high_in_start" and item["own"][1] == [0, 1, 2]:
                allowed = START_PULSE_ON_FIRST_SAMPLES_OFFSETS
                cover["start_pulse_on_first_samples"] += 1
            elif item["kind"] == "high_in_start":
                allowed = BEHIND_START_PULSE_OFFSETS
            else:
                allowed = BEHIND_STOP_PULSE_OFFSETS
            if offset not in allowed:
                report(index, f"placed {offset:+d} ticks from its first tick, outside {allowed}")
            # the frame behind is right behind the previous one, whose last
            # stop sample tick S is two ticks before its first low sample
            stop_tick = first - 2
            where_a = place["A"] - stop_tick
            row = {"before_s_high": "before_s_high", "later": "later"}.get(
                place["row"], "before_s" if where_a < 0 else "on_s" if where_a == 0 else "after_s")
            cover[f"stop_c{count}_h{high}_{stream.rate}"] += 1
            cover[f"behind_{item['kind']}_{stream.rate}"] += 1
            cover[f"behind_lead_{lead}".replace("-", "minus")] += 1
            cover[f"behind_placed_{name}"] += 1
            cover[f"behind_row_{row}"] += 1
            cover["next_edge_before_s"] += follows_next and where_a < 0
            cover["next_edge_near_s"] += follows_next and where_a >= 0
        elif item["group"] == "start_pulse":
            on_first = item["own"][1] == [0, 1, 2]
            cover["start_pulse_on_first_samples"] += on_first
            assert edge_cycle == item["start_edge"], where
            allowed = START_PULSE_ON_FIRST_SAMPLES_OFFSETS if on_first else START_PULSE_OFFSETS
            if offset not in allowed:
                report(index, f"placed {offset:+d} ticks from its first tick, outside {allowed}")
            cover[f"start_pulse_{stream.rate}"] += 1
            cover[f"start_pulse_placed_{name}"] += 1
            cover["est_5_after_start_pulse"] += place["est"] == EST_MAX
        else:
            assert edge_cycle == (item["pulse_fall"] if item["kept"] else item["start_edge"]), \
                where
            if offset not in IDLE_PULSE_OFFSETS:
                cover[f"idle_pulse_outside_{name}"] += 1
                report(index, f"placed {offset:+d} ticks from its first tick, outside "
                       f"{IDLE_PULSE_OFFSETS}")
            cover[f"idle_pulse_{stream.rate}"] += 1
            cover[f"idle_pulse_placed_{name}"] += 1
            cover["idle_pulse_kept" if item["kept"] else "idle_pulse_freed"] += 1
        cover["frames"] += 1


# Tick periods of the sweeps of the three 8x rules of spec 4.2 "Set", 4.3
# and 4.4 (the stop set, the ages from the edge's first tick, the clock
# sample after a run of three votes), all at ACC_W 32: 1.7 clocks (ticks on
# consecutive cycles, so that a tick comes in the set cycle; spec 4.3's
# margins are stated for two clocks and more, so there only the two
# implementations' agreement is checked), two clocks, and 3.3, 4.29, 8.02
# and 9.44 clocks.
MEND_RATES = {"p1.7": STOP_PULSE_RATES["p1.7"], "p2": 1 << 31, "p3.3": 1_301_505_241,
              "p4.29": round((1 << 32) / 4.29), "p8.02": 535_532_082, "p9.44": 454_975_349}
# Formats of the stop-set sweep: 8N1 (a 0 last data bit), 8E1 and 8O1 (a 0
# parity bit) and 8N2 with the first stop bit 0 (a framing error; the set
# then comes in the second stop's decision cycle).
STOP_SET_FORMATS = (dict(parity=PAR_NONE), dict(parity=1), dict(parity=PAR_ODD),
                    dict(parity=PAR_NONE, two_stop=1))
# Cases per stream of the sweeps: each stream is one comparison of the two
# implementations.
MEND_CASES_PER_STREAM = 16
# Cases drawn per rate of the start-pulse sweep where a tick period holds
# more than six clocks (every combination elsewhere).
START_SWEEP_SLOW_CASES = 160


class _MendStream(_GridStream):
    """One stream of the mend's sweeps: frames of one 8x format on the tick
    grid of a rate of MEND_RATES, each bit edge ``lag`` clocks before its
    first tick sample (or, for a lag of a tick period or more, on the clock
    after the tick before it); ``levels`` holds sync, ``plan`` one dict per
    frame with the fields expected from the bits sent."""

    def __init__(self, rng, rate, fmt, cases):
        from model.ot_types import ChCfg
        inc = MEND_RATES[rate]
        self.rng, self.rate = rng, rate
        self.period = (1 << 32) / inc
        self.longest = -(-2 * (1 << 32) // inc)        # ceil(2P) clock samples
        self.cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1,
                         trig_break_en=1, idle_gap=1, **fmt)
        self.adopt = rng.randint(0, 5)
        self.stop1 = 9 + (self.cfg.parity != PAR_NONE)
        self.frame_bits = self.stop1 + 1 + self.cfg.two_stop
        horizon = (cases + 2) * (2 * self.frame_bits + 4) * 8 + 64
        self.ticks = tick_cycles([(self.adopt + 1, inc)],
                                 int(horizon * self.period) + self.adopt + 8, 32)
        self.levels, self.plan = [], []
        self.pos, self.cases = 3 * 8, 0



    def put_frame(self, first, lag, bits, pulses, want, **facts):
        """A frame from tick ``first``, its bit edges on the tick grid."""
        self.put_edges([self.edge(first + 8 * position, lag) for position in range(len(bits))],
                       bits, pulses, want, **facts)

    def put_edges(self, edges, bits, pulses, want, **facts):
        """A frame with its bit edges in ``edges`` and ``pulses`` [(level,
        first cycle, first cycle after)]; ``want``: (data, parity_err,
        framing_err, brk). Its plan dict holds ``first``, the first tick at
        or after its start edge."""
        for edge, level in zip(edges, bits):
            self.levels.append((edge, level))
        for level, begin, end in pulses:
            self.levels += [(begin, level), (end, 1 - level)]
        self.plan.append(dict(first=bisect_right(self.ticks, edges[0] - 1), bits=bits,
                              want=want, start_edge=edges[0], **facts))

    def sender_edges(self, start_edge, bit_count):
        """The bit edges of a sender at the nominal rate (bits of 8P clocks,
        at a random phase within the clock) from ``start_edge``, the last
        one the end of bit ``bit_count - 1``."""
        phase = self.rng.random()
        return [start_edge + round(k * 8 * self.period + phase) - round(phase)
                for k in range(bit_count + 1)]

    def stop_set_case(self, samples, index, next_lag, lag):
        """A frame whose last stop bit, after a 0 bit (its last data bit,
        its parity bit, or a 0 first stop bit), holds ``samples`` (7 or 8)
        tick samples and a low pulse on three of them, from the clock of its
        ``index``-th one to the clock of the third (under two ticks), and
        the next frame right behind it, its start edge ``next_lag`` clocks
        before its first tick. The stop bit begins ``lag`` clocks before its
        first tick sample (seven samples: on the clock after the tick
        before). Tried behind up to eight more idle ticks; returns whether
        it was placed (the pulse inside the stop bit with a high clock on
        each side, its three ticks under 2P)."""
        ticks = self.ticks
        if samples == 7:
            lag = 1 << 20
        for idle in range(8):
            first = self.pos + 16 + idle
            last = first + 8 * (self.frame_bits - 1)
            behind = last + samples
            begin, end = ticks[last + index], ticks[last + index + 2] + 1
            start_edge = ticks[behind] - next_lag
            if index + 3 <= samples and start_edge > ticks[behind - 1] \
                    and self.edge(last, lag) < begin and end < start_edge \
                    and ticks[last + index + 2] - ticks[last + index] < 2 * self.period:
                break
        else:
            return False
        while True:
            data = self.rng.randint(1, 0xFF)
            bits = self.bits_of(data)
            if self.cfg.two_stop:
                bits[self.stop1] = 0
            if bits[self.frame_bits - 2] == 0:
                break
        self.put_frame(first, lag, bits, [(0, begin, end)], (data, 0, self.cfg.two_stop, 0),
                       kind="stop_set", samples=samples, index=index)
        data_behind = self.rng.randint(0, 0xFF)
        self.put_frame(behind, next_lag, self.bits_of(data_behind), [], (data_behind, 0, 0, 0),
                       kind="behind", samples=samples, index=index, pulse_fall=begin)
        self.pos = behind + 8 * self.frame_bits
        self.cases += 1
        return True

    def fast_front(self, first):
        """A clean frame right in front of one whose first tick is tick
        ``first``, from a sender fast by a tick: its bit edges one clock
        before its ticks ``8 * frame_bits - 1`` up to ``first``, so that its
        last stop bit holds seven tick samples and the next frame's first
        tick is the tick after its last stop sample tick S (placed for its
        own first tick, shift 0: S = its first tick + 8 (frame_bits - 1) +
        6)."""
        front = first - 8 * self.frame_bits + 1
        data = self.rng.randint(0, 0xFF)
        self.put_frame(front, 1, self.bits_of(data), [], (data, 0, 0, 0), kind="fast_front",
                       covered=[], back_to_back=False)

    def start_pulse_case(self, lag, begin_after, length, back_to_back, fast=False):
        """A frame sent at the nominal rate (sender_edges: its bits hold
        seven, eight or nine tick samples) whose start edge is ``lag``
        clocks before the first tick at or after it, with a high pulse of
        ``length`` clock samples (up to ceil(2P)) beginning ``begin_after``
        clocks after the edge, within the start bit's first three tick
        periods; behind two idle bits, or right behind a clean frame
        (``back_to_back``), at the nominal rate or, with ``fast``, from a
        sender fast by a tick (fast_front: the start edge comes before the
        tick after S, the placement table's second row). Of the places up
        to eight idle ticks later, the first where the pulse covers the
        most tick samples. Returns whether it was placed."""
        ticks = self.ticks
        places = []
        for idle in range(8):
            first = self.pos + 16 + idle + (8 * self.frame_bits if back_to_back else 0)
            start_edge = ticks[first] - lag
            if start_edge > ticks[first - 1]:
                begin = start_edge + begin_after
                places.append((-sum(begin <= ticks[first + k] < begin + length
                                    for k in range(4)), idle, first))
        if not places:
            return False
        _, _, first = min(places)
        start_edge = ticks[first] - lag
        if back_to_back and fast:
            self.fast_front(first)
        elif back_to_back:
            span = self.sender_edges(0, self.frame_bits)[-1]
            before = self.sender_edges(start_edge - span, self.frame_bits)
            before[-1] = start_edge
            data = self.rng.randint(0, 0xFF)
            self.put_edges(before[:-1], self.bits_of(data), [], (data, 0, 0, 0), kind="clean",
                           covered=[], back_to_back=False)
        edges = self.sender_edges(start_edge, self.frame_bits)
        begin = start_edge + begin_after
        data = self.rng.randint(0, 0xFF)
        covered = [k for k in range(4) if begin <= self.ticks[first + k] < begin + length]
        self.put_edges(edges[:-1], self.bits_of(data), [(1, begin, begin + length)],
                       (data, 0, 0, 0), kind="start_pulse", covered=covered,
                       back_to_back=back_to_back, fast=fast)
        self.pos = bisect_right(self.ticks, edges[-1] - 1)
        self.cases += 1
        return True

    def start_pulse_train(self, count):
        """``count`` frames back to back at the nominal rate (sender_edges),
        each holding random data and a high pulse of a random length of one
        clock sample up to ceil(2P) beginning a random number of clocks,
        one up to ceil(3P), after its start edge (within the start bit's
        first three tick periods), and a clean frame right behind the last;
        the first start edge behind two idle bits, at a random clock of a
        tick period. The plan's ``pulse`` is (first cycle, first cycle
        after) or None."""
        ticks, rng = self.ticks, self.rng
        three = -(-3 * (1 << 32) // MEND_RATES[self.rate])
        first = self.pos + 16
        start_edge = ticks[first] - rng.randint(0, ticks[first] - ticks[first - 1] - 1)
        bits_per_frame = self.frame_bits
        edges = self.sender_edges(start_edge, bits_per_frame * (count + 1))
        for number in range(count + 1):
            frame_edges = edges[number * bits_per_frame:(number + 1) * bits_per_frame + 1]
            data = rng.randint(0, 0xFF)
            pulses, pulse = [], None
            if number < count:
                begin = frame_edges[0] + rng.randint(1, three)
                pulse = (begin, begin + rng.randint(1, self.longest))
                pulses = [(1, *pulse)]
            self.put_edges(frame_edges[:-1], self.bits_of(data), pulses, (data, 0, 0, 0),
                           kind="train_pulse" if pulse else "train_clean", pulse=pulse,
                           number=number)
        self.pos = bisect_right(ticks, edges[-1] - 1)
        self.cases += count + 1
        return True

    def vote_after_case(self, end_before, length, fast=False):
        """A frame at the nominal rate whose start bit holds seven tick
        samples (its edge on the clock after a tick, data bit 0's on the
        clock of its eighth tick sample), data bit 0 high, and a high pulse
        of ``length`` clock samples whose last clock sample is
        ``end_before`` clocks before its fifth tick sample, its fourth or
        later; behind two idle bits, or with ``fast`` right behind a clean
        frame from a sender fast by a tick (fast_front). Behind that frame
        the start edge comes on the tick after its S, and the samples
        follow the pulse's end but at most two ticks after A, two ticks
        late: the re-qualification votes the start bit's last three tick
        samples, low, with the pulse on the clock before them (``end_before``
        1) and their own level on the clock after them, and data bit 0's
        first two. From two clocks a tick the low run before the pulse is
        long (spec 4.6), and the long start (spec 4.3) places the frame for
        A instead. Returns whether it was placed."""
        ticks = self.ticks
        first = self.pos + 16 + (8 * self.frame_bits if fast else 0)
        start_edge = ticks[first - 1] + 1
        end = ticks[first + 4] - end_before + 1
        begin = end - length
        if end - 1 < ticks[first + 3] or begin <= start_edge:
            return False
        data = self.rng.randint(0, 0x7F) * 2 + 1
        edges = [start_edge] + self.sender_edges(ticks[first + 7], self.frame_bits - 1)
        covered = [k for k in range(7) if begin <= ticks[first + k] < end]
        if fast:
            self.fast_front(first)
        self.put_edges(edges[:-1], self.bits_of(data), [(1, begin, end)], (data, 0, 0, 0),
                       kind="vote_after", covered=covered, back_to_back=fast, fast=fast)
        self.pos = bisect_right(ticks, edges[-1] - 1)
        self.cases += 1
        return True



def _mend_stream_run(stream, label):
    """Both implementations on one stream (_compare); the frames as sent,
    no false start and, where the margins apply (tick periods of two
    clocks or more), every frame's gap flag the sender's idle line's
    (_gap_flags_sent, idle_gap 1), every frame's timestamp the last load of
    the edge register at or before its start edge (_start_edges with the
    run's set cycles), the lead of every start spec 4.3's placement table
    (_lead_oracle). Every set cycle is a completion of a frame on a low
    filtered line (the trace's), and every such completion a set cycle.
    Returns (trace, frames, placements or None, loads)."""
    pend, transitions, end = stream.stimulus()
    ts_of = lambda c: 5 + 3 * c  # noqa: E731  distinct value per cycle
    model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
    # completions (not breaks) that go to HUNT, on a low filtered line
    states = trace["states"]
    lows = sorted(f.line_done_cycle for f in frames + model.dropped
                  if not f.brk and not trace["line"][f.line_done_cycle]
                  and states[f.line_done_cycle + 1] == HUNT)
    assert model.set_cycles == lows, (label, model.set_cycles, lows)
    _receiver_alone_check(label, model, pend, trace, end, ts_of)
    if stream.period < 2:
        return trace, frames, None, []
    assert not model.false_starts, (label, model.false_starts)
    assert len(frames) == len(stream.plan), (label, stream.plan, frames)
    for item, frame in zip(stream.plan, frames):
        assert (frame.data, frame.parity_err, frame.framing_err, frame.brk) == item["want"], (
            label, item, frame)
    gaps = _gap_flags_sent([item["start_edge"] for item in stream.plan],
                           8 * stream.frame_bits * stream.period, 8 * stream.period)
    for item, frame, gap in zip(stream.plan, frames, gaps):
        assert frame.gap == gap, (label, "gap flag", item, frame, gap)
    loads = _start_edges([(c + 1, level) for c, level in transitions], stream.ticks,
                         model.set_cycles)
    for item, frame in zip(stream.plan, frames):
        edge_cycle = max(c for c in loads if c <= item["start_edge"])
        assert frame.edge_cycle == edge_cycle and frame.ts == ts_of(edge_cycle), (
            label, item, frame, edge_cycle)
    assert model.starts == _lead_oracle(trace), (label, model.starts, _lead_oracle(trace))
    return trace, frames, _start_placements(trace), loads


def _model_run(label, pend, transitions, end, ts_of):
    """A channel model at OVERSAMPLE 8 and ACC_W 32 given the pending
    copies ``pend``, run on ``transitions`` to ``end`` and compared with the
    per-clock reference (_compare). Returns (model, trace, frames)."""
    model = RxModel(8, 32)
    for item in pend:
        model.set_cfg(*item)
    trace, frames = _compare(label, model, pend, transitions, end, 8, ts_of)
    return model, trace, frames


def _receiver_alone_check(label, model, pend, trace, end, ts_of):
    """The channel run ``model`` (RxModel) against its parts alone: the
    glitch filter (glitch_filter_run with the run's set cycles) gives the
    line the receiver saw; UartRxModel with the channel's ticks, sync and
    adopted configuration, with line_i from its own filter and sets
    (line_transitions None) and with that line given, gives the same
    frames, starts, set cycles, line, deferred starts and idle_o (adopt_i
    the channel's adoptions that change the settings, cfg_i the copy each
    adoption loads from the next cycle on)."""
    from model.ot_types import ChCfg
    ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
    sync = normalize([(cycle, level) for cycle, level in enumerate(trace["sync"])])
    assert glitch_filter_run(ticks, sync, end, model.set_cycles) == model.line_transitions, (
        label, "glitch_filter_run with the sets differs from the channel's line")
    pend = sorted(pend, key=lambda item: item[0])
    schedule, adopts = [(-1, ChCfg())], []
    for cycle, changed in zip(model.adopt_cycles, model.adopt_changed):
        copy_now = [cfg for at, cfg in pend if at <= cycle][-1]
        schedule.append((cycle + 1, clamp_ch_cfg(copy_now, model.acc_w)))
        if changed:
            adopts.append(cycle)
    fields = ("start_cycle", "place_cycle", "done_cycle", "strobe_cycle", "ts", "data",
              "parity_err", "framing_err", "brk", "gap")
    want = [tuple(getattr(f, name) for name in fields) for f in model.engine.frames]
    # low_long_i: the low-run measure on the channel's sync, ticks and phase
    # (spec 4.6), which must be the per-clock reference's in every cycle
    long_cycles = low_run_cycles(trace["sync"], ticks, trace["phase"])
    assert long_cycles == [c for c, level in enumerate(trace["long"]) if level], (
        label, "low_run_cycles differs from the channel's measure")
    low_long = low_run_transitions(sync, ticks, trace["phase"], end)
    for line, inputs in ((None, dict(phase=trace["phase"])),
                         (model.line_transitions, dict(low_long=low_long))):
        alone = UartRxModel(8)
        frames = alone.run(ticks, line, sync, schedule, end, ts_of=ts_of,
                           adopt_cycles=adopts, **inputs)
        got = [tuple(getattr(f, name) for name in fields) for f in frames]
        assert got == want, (label, "receiver alone", line is None, got, want)
        assert alone.set_cycles == model.set_cycles and alone.starts == model.starts, (
            label, "receiver alone", line is None, alone.set_cycles, alone.starts)
        assert alone.line_transitions == model.line_transitions, (label, "receiver alone line")
        assert (alone.long_arms, alone.long_starts, alone.long_alts) == (
            model.long_arms, model.long_starts, model.long_alts), (
            label, "receiver alone long starts", alone.long_starts, model.long_starts,
            alone.long_alts, model.long_alts)
        assert (alone.defers, alone.firm_cycles) == (model.defers, model.firm_cycles), (
            label, "receiver alone deferred starts", alone.defers, model.defers,
            alone.firm_cycles, model.firm_cycles)
        assert alone.engine.state_changes == model.engine.state_changes, (
            label, "receiver alone states")


def _stop_set_specs(rng, rate):
    """The cases of the stop-set sweep at ``rate``: (samples, index of the
    pulse's first tick sample in the stop bit, the next frame's lag, the
    stop bit's lag), every combination where a tick period holds up to six
    clocks, the lags at the ends and the middle of a tick period above."""
    gap = -(-(1 << 32) // MEND_RATES[rate])
    lags = range(gap) if gap <= 6 else (0, 1, gap // 2, gap - 1)
    return [(samples, index, next_lag, rng.choice(lags)) for samples in (7, 8)
            for index in range(samples - 2) for next_lag in lags]


def _stop_set_check():
    """The stop set (spec 4.2 "Set", 4.3 STOP1 and STOP2, 4.4): at every
    rate of MEND_RATES but two clocks (where no pulse under two ticks
    reaches three tick samples) and in every format of STOP_SET_FORMATS, a
    low pulse under two ticks on every three consecutive tick samples of a
    last stop bit of seven and of eight tick samples after a 0 bit, with
    the next frame right behind at every clock of a tick period
    (_MendStream.stop_set_case); both implementations agree
    (_mend_stream_run). From two clocks a tick on: both frames as sent, no
    false start, and where the completion set the filter, the frame behind
    takes its own start edge and is placed for its own first tick. Must
    exercise sets at every rate, with seven and with eight tick samples,
    the seven-sample case with the pulse on the stop bit's third to fifth
    samples at every rate from 3.3 clocks on, a set in the second stop's
    decision cycle, a falling edge in the set cycle, and at 1.7 clocks a
    tick in the set cycle. Returns the counts."""
    import random
    from collections import Counter
    cover = Counter()
    for rate in MEND_RATES:
        if rate == "p2":
            continue
        rng = random.Random(f"rx-model-self-check-stop-set-{rate}")
        for fmt_index, fmt in enumerate(STOP_SET_FORMATS):
            specs = _stop_set_specs(rng, rate)
            stream, number = None, 0
            while specs or stream is not None:
                if stream is None:
                    stream = _MendStream(rng, rate, fmt, MEND_CASES_PER_STREAM)
                if specs and stream.cases < MEND_CASES_PER_STREAM:
                    stream.stop_set_case(*specs.pop())
                    continue
                label = f"stop set {rate} format {fmt_index} {number}"
                number += 1
                trace, frames, placements, _ = _mend_stream_run(stream, label)
                sets = set(trace["set_cycles"])
                ticks = trace["ticks"]
                for cycle in sets:
                    cover[f"set_{rate}"] += 1
                    cover["set_with_tick"] += ticks[cycle]
                    cover["set_with_fall"] += cycle in trace["edge_loads"] and \
                        trace["sync"][cycle - 1] == 1 and trace["sync"][cycle] == 0
                    cover["set_in_stop2"] += fmt.get("two_stop", 0)
                if placements is None:
                    stream = None
                    continue
                for pair in range(0, len(frames), 2):
                    first, behind = frames[pair], frames[pair + 1]
                    item = stream.plan[pair + 1]
                    name = f"s{item['samples']}_i{item['index']}"
                    place = placements[behind.place_cycle]
                    offset = place["placed"] - item["first"]
                    if first.done_cycle in sets:
                        cover[f"set_{name}_{rate}"] += 1
                        cover[f"set_s{item['samples']}"] += 1
                        assert behind.edge_cycle == item["start_edge"] and offset == 0, (
                            label, item, behind, place)
                    else:
                        assert offset in (-1, 0), (label, item, behind, place)
                        cover[f"no_set_{name}_placed_{offset}".replace("-", "minus")] += 1
                stream = None
    wanted = [f"set_{rate}" for rate in MEND_RATES if rate != "p2"] + [
        f"set_s7_i2_{rate}" for rate in ("p3.3", "p4.29", "p8.02", "p9.44")] + [
        "set_s7", "set_s8", "set_in_stop2", "set_with_fall", "set_with_tick"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"stop-set cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


def _start_pulse_specs(rng, rate):
    """The cases of the start-pulse sweep at ``rate``: (the start edge's
    lag, the pulse's beginning in clocks after the edge, its length in
    clock samples, back to back), every start edge clock of a tick period,
    every beginning over the start bit's first three tick periods and every
    length up to ceil(2P) where a tick period holds up to six clocks, a
    draw of START_SWEEP_SLOW_CASES of them above, and there the pulses of
    the two longest lengths from the clock of the first tick after the
    edge; each once more right behind a frame from a sender fast by a tick
    (``fast``: the start edge on the tick after S), where a tick period
    holds up to six clocks, a draw of half as many above; then the cases of
    _MendStream.vote_after_case, every clock of the pulse's end between the
    start bit's fourth and fifth tick samples with every length up to
    ceil(2P), behind idle bits and behind such a fast frame. Each as
    (method, arguments)."""
    inc = MEND_RATES[rate]
    gap = -(-(1 << 32) // inc)
    longest = -(-2 * (1 << 32) // inc)
    three = -(-3 * (1 << 32) // inc)
    specs = [(lag, begin, length, rng.random() < 0.3) for lag in range(gap)
             for begin in range(1, three + 1) for length in range(1, longest + 1)]
    if gap > 6:
        # and every pulse of the two longest lengths from the first tick's clock
        specs = rng.sample(specs, START_SWEEP_SLOW_CASES) + [
            (lag, lag, length, False) for lag in range(1, gap)
            for length in (longest - 1, longest)]
    fast = [(*spec[:3], True, True) for spec in (
        specs if gap <= 6 else rng.sample(specs, START_SWEEP_SLOW_CASES // 2))]
    return [("start_pulse_case", spec) for spec in specs + fast] + [
        ("vote_after_case", (end_before, length, fast)) for end_before in range(1, gap + 1)
        for length in range(1, longest + 1) for fast in (False, True)]


# The rates at which single-pulse frames still give a start or data vote
# kept by the clock sample after its run (spec 4.3, "kept_by_after").
KEPT_BY_AFTER_RATES = ("p1.7",)


def _start_pulse_check():
    """Ages from the edge's first tick and the clock sample after a run of
    three votes (spec 4.3): at every rate of MEND_RATES, frames whose start
    bit holds a high pulse of one clock sample up to ceil(2P) beginning on
    any clock of its first three tick periods, the start edge on any clock
    of a tick period (_MendStream.start_pulse_case), behind two idle bits
    or right behind the frame before; both implementations agree
    (_mend_stream_run), and from two clocks a tick on every frame as sent
    with its own start edge, placed 0..+2 ticks from its first tick
    (spec 4.3's margins). Must exercise, at every rate from two clocks on,
    pulses over the edge's first one, two and three tick samples (the first
    tick after the edge sampling high), and sample votes that keep a run
    of three with the other level on the clock before it and its own on
    the clock after it (trace "kept_by_after"), in the start
    re-qualification too, at the rates of KEPT_BY_AFTER_RATES: from two
    clocks a tick the frames of _MendStream.vote_after_case, which placed
    such a vote two ticks late, are seven-sample start bits whose low run
    before the pulse is long, which the long start (spec 4.3) places for A.
    Returns the counts."""
    import random
    from collections import Counter
    cover = Counter()
    for rate in MEND_RATES:
        rng = random.Random(f"rx-model-self-check-start-pulse-{rate}")
        specs = _start_pulse_specs(rng, rate)
        stream, number = None, 0
        while specs or stream is not None:
            if stream is None:
                fmt = dict(parity=rng.randint(0, 2), two_stop=rng.randint(0, 1))
                stream = _MendStream(rng, rate, fmt, MEND_CASES_PER_STREAM)
            if specs and stream.cases < MEND_CASES_PER_STREAM:
                method, spec = specs.pop()
                getattr(stream, method)(*spec)
                continue
            label = f"start pulse {rate} {number}"
            number += 1
            trace, frames, placements, _ = _mend_stream_run(stream, label)
            for _, state in trace["kept_by_after"]:
                cover[f"kept_by_after_{STATE_NAMES[state]}"] += 1
                cover[f"kept_by_after_{rate}"] += 1
            if placements is not None:
                for item, frame in zip(stream.plan, frames):
                    offset = placements[frame.place_cycle]["placed"] - item["first"]
                    assert frame.edge_cycle == item["start_edge"] and offset in \
                        START_PULSE_OFFSETS, (label, item, frame, offset)
                    cover[f"placed_{offset}"] += 1
                    cover[item["kind"]] += 1
                    if item["kind"] == "vote_after":
                        cover[f"vote_after_covers_{len(item['covered'])}_{rate}"] += 1
                        continue
                    # the tick samples from the edge's first one that the pulse covers
                    head = 0
                    while head in item["covered"]:
                        head += 1
                    cover[f"first_ticks_high_{head}_{rate}"] += 1
                    cover["back_to_back"] += item["back_to_back"]
            stream = None
    wanted = [f"first_ticks_high_{count}_{rate}" for count in (1, 2, 3)
              for rate in MEND_RATES if rate not in ("p1.7", "p2")] + [
        f"kept_by_after_{rate}" for rate in KEPT_BY_AFTER_RATES] + [
        "first_ticks_high_1_p2", "first_ticks_high_2_p2", "kept_by_after_START",
        "back_to_back"] + [f"placed_{offset}" for offset in START_PULSE_OFFSETS]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"start-pulse cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


# The stop reference tick (spec 4.3): streams of back-to-back 8N1 frames at
# the nominal rate, each with a high pulse under two ticks early in its
# start bit (_MendStream.start_pulse_train), at these rates; per stream
# STOP_REF_FRAMES such frames and a clean one behind them; STOP_REF_STREAMS
# streams per rate.
STOP_REF_RATES = ("p3.3", "p4.29", "p8.02", "p9.44")
STOP_REF_FRAMES = 12
STOP_REF_STREAMS = 40
# The example of the stop reference tick, 8N1 at 4.29 clocks a tick (baud_inc
# 1,001,157,878, ACC_W 32), in the cycles of sync_i (rx_i two cycles
# earlier): (start edge, data, high pulse (first cycle, last cycle) or
# None) per frame, back to back at the nominal rate, bit k's edge
# round(8kP) clocks after the start edge; tick cycles it names; end cycle.
# The low run before 0x87's pulse (over its third and fourth tick samples,
# 2009 and 2014) is long (spec 4.6), so the long start takes it after its
# third tick, placed for A (shift 0); 0x98's is not, and the flip six
# ticks after its A places it two ticks late (shift 2). Without the long
# start 0x87 would be placed two ticks late too, and with S the last stop
# sample tick followed by 0x9C with a framing error, 0x24 lost; with it, S
# the last stop sample tick gives the frames sent as well.
STOP_REF_EXAMPLE = (1_001_157_878,
                    ((1997, 0x87, (2007, 2014)), (2340, 0x98, (2348, 2352)), (2683, 0x24, None)),
                    (1996, 2001, 2005, 2009, 2014, 2018, 2022, 2026, 2340, 2344, 2348, 2352,
                     2357),
                    3200)
# Model cycle of the example's cycle 0; the channel adopts its settings
# there, so that its increment counts from cycle 1.
STOP_REF_OFFSET = 10
# The example of S from the bound edge: stream 4 of the stop-reference trial
# at 8.02 clocks a tick (baud_inc 535,532,082, adopted in cycle 1). Its
# frame 5 (0xDA), whose start-bit pulse begins on its third tick sample
# after a long low run, is taken by the long start (spec 4.3: base 2, lead
# 0, shift 0) under either rule for S; frame 6 (0x64) is placed two ticks
# after its A (shift 2) and, with S from the base edge (shift base - est),
# gets shift 0; every frame is as sent under both. (rate, stream, frame,
# sync transitions over that frame and the next.)
STOP_REF_BOUND_EXAMPLE = (
    "p8.02", 4, 5,
    ((3532, 0), (3553, 1), (3565, 0), (3660, 1), (3724, 0), (3788, 1), (3917, 0), (3981, 1),
     (4173, 0), (4182, 1), (4199, 0), (4366, 1), (4430, 0), (4558, 1), (4687, 0), (4751, 1)))


def _stop_ref_streams(rate):
    """(number, _MendStream) of the stop-reference trial at ``rate``."""
    import random
    rng = random.Random(f"rx-model-self-check-stop-ref-{rate}")
    for number in range(STOP_REF_STREAMS):
        stream = _MendStream(rng, rate, dict(parity=PAR_NONE), STOP_REF_FRAMES + 1)
        stream.start_pulse_train(STOP_REF_FRAMES)
        yield number, stream


def _stop_ref_example_check():
    """STOP_REF_EXAMPLE at the channel level: the ticks it names are the
    accumulator's, both implementations agree, the records are the frames
    sent, no flags, each stamped with its own start edge; 0x87 is taken by
    a long start with base 2 after its pulse's first tick (spec 4.3, shift
    0), 0x98 is placed two ticks after its A (shift 2); with S the last
    stop sample tick the records are the same. Returns the records, starts,
    shifts and long starts in the example's cycles."""
    from model.ot_types import ChCfg
    inc, sent, named_ticks, end = STOP_REF_EXAMPLE
    offset = STOP_REF_OFFSET
    period = (1 << 32) / inc
    levels = []
    for start_edge, data, pulse in sent:
        bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
        levels += [(start_edge + round(k * 8 * period), level) for k, level in enumerate(bits)]
        if pulse is not None:
            levels += [(pulse[0], 1), (pulse[1] + 1, 0)]
    levels = normalize(levels)
    ticks = set(tick_cycles([(offset + 1, inc)], end + offset, 32))
    assert all(cycle + offset in ticks for cycle in named_ticks), "example ticks differ"
    cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
    pend = [(offset, cfg)]
    # sync in cycle c holds what the first flop held from c - 1
    transitions = [(cycle + offset - 1, level) for cycle, level in levels]
    name = "stop reference example"
    ts_of = lambda c: c - offset  # noqa: E731  the example's cycle of the edge
    results = {}
    for stop_ref in (True, False):
        model = RxModel(8, 32)
        model._stop_ref = stop_ref
        for item in pend:
            model.set_cfg(*item)
        if stop_ref:
            _, frames = _compare(name, model, pend, transitions, end + offset, 8, ts_of)
        else:
            frames = model.run(transitions, end + offset, ts_of)
        results[stop_ref] = [(f.data, f.ts, f.parity_err, f.framing_err, f.brk)
                             for f in frames]
        if stop_ref:
            shifts = [(c - offset, shift) for c, shift in model.shifts]
            starts = [(c - offset, lead) for c, lead in model.starts]
            long_starts = [(c - offset, base, STATE_NAMES[state])
                           for c, base, state in model.long_starts]
    assert results[True] == [(data, edge, 0, 0, 0) for edge, data, _ in sent], (
        name, results[True])
    assert [shift for _, shift in shifts] == [0, 2, 0], (name, shifts)
    # the long start after 0x87's third tick sample (the pulse's first)
    assert long_starts == [(named_ticks[3] + 1, FILTER_DELAY, "START")], (name, long_starts)
    old = results[False]
    assert old == results[True], (name, "S the last stop sample tick", old)
    return dict(records=results[True], starts=starts, shifts=shifts, before=old,
                long_starts=long_starts)


def _stop_ref_bound_example_check():
    """STOP_REF_BOUND_EXAMPLE: the stream holds the sync transitions named;
    with spec 4.3's S (from Z) both implementations agree, every frame is
    as sent, each stamped with its own start edge, and some frame takes the
    second row with Y two ticks after A (shift 2), with the frame behind it
    as sent; the frame named is a long start with base 2 (lead 0, shift 0)
    and the next has shift 2. With S from the base edge (rule "base") every
    frame is as sent too, the frame named the same long start and the next
    with shift 0. Returns the records (data, edge cycle, parity_err,
    framing_err, brk) of the frame named and the next, the starts (cycle,
    lead, shift) of both, under both rules, and the frames of the stream in
    the second row with Y two ticks after A."""
    from itertools import islice
    rate, number, index, shown = STOP_REF_BOUND_EXAMPLE
    name = "stop reference bound example"
    (_, stream), = islice(_stop_ref_streams(rate), number, number + 1)
    pend, transitions, end = stream.stimulus()
    plan = stream.plan
    first, last = plan[index]["start_edge"], plan[index + 2]["start_edge"]
    got = tuple((c + 1, level) for c, level in transitions if first <= c + 1 < last)
    assert got == shown, (name, "sync transitions differ", got)
    want = [(*item["want"], item["start_edge"]) for item in plan]
    out = {}
    for rule in (True, "base"):
        model = RxModel(8, 32)
        model._stop_ref = rule
        for item in pend:
            model.set_cfg(*item)
        if rule is True:
            trace, frames = _compare(name, model, pend, transitions, end, 8, lambda c: c)
        else:
            frames = model.run(transitions, end, lambda c: c)
        records = [(f.data, f.parity_err, f.framing_err, f.brk, f.edge_cycle) for f in frames]
        shift_of, lead_of = dict(model.shifts), dict(model.starts)
        starts = [(f.place_cycle, lead_of[f.place_cycle], shift_of[f.place_cycle])
                  for f in frames[index:index + 2]]
        long_of = {cycle: base for cycle, base, _ in model.long_starts}
        assert long_of.get(starts[0][0]) == FILTER_DELAY and starts[0][1:] == (0, 0) \
            and starts[1][2] == (LATE_MAX if rule is True else 0), (name, rule, starts)
        if rule is True:
            assert records == want and not model.false_starts, (name, records)
            placements = _start_placements(trace)
            second_row = [number for number, frame in enumerate(frames)
                          if placements[frame.place_cycle]["row"] == "near_s"
                          and not placements[frame.place_cycle]["long"]
                          and placements[frame.place_cycle]["Y"]
                          - placements[frame.place_cycle]["A"] == LATE_MAX]
            assert second_row and all(
                shift_of[frames[number].place_cycle] == LATE_MAX for number in second_row) \
                and second_row[0] + 1 < len(frames), (name, second_row, model.shifts)
        else:
            assert records == want and not model.false_starts, (name, rule, records)
        out[rule] = dict(records=[(r[0], r[4], *r[1:4]) for r in records[index:index + 2]],
                         starts=starts)
    return dict(records=out[True]["records"], starts=out[True]["starts"],
                base_records=out["base"]["records"], base_starts=out["base"]["starts"],
                second_row=second_row)


def _stop_ref_check(defer=False):
    """Back-to-back frames with a high pulse early in each start bit
    (_stop_ref_streams): both implementations agree (_compare, with
    _shift_zero_check), the channel against its parts alone
    (_receiver_alone_check), the lead of every start spec 4.3's placement
    table (_lead_oracle, which derives each frame's S from its own shift),
    and every frame as sent: its data, no error flag, the gap flag of the
    sender's idle line (_gap_flags_sent: clear back to back, however late a
    start-bit pulse makes the flip), no false start, its timestamp its own
    start edge. Then STOP_REF_EXAMPLE
    (_stop_ref_example_check) and STOP_REF_BOUND_EXAMPLE
    (_stop_ref_bound_example_check). Must exercise at every rate shifts of
    1 and 2, frames behind a shifted frame, starts on S or the tick after
    it, and runs in which the stop reference tick changes a start against
    S the last stop sample tick; and runs in which S from Z changes a
    start against S from the base edge. Returns the counts; the frames not
    as sent, each with its stimulus, fail the check (with ``defer``, they
    are returned in ``_stop_ref_check.not_as_sent`` for the caller to fail
    on)."""
    cover = Counter()
    not_as_sent = []
    before = _shift_zero_check.cover["runs_that_differ"]
    before_base = _shift_zero_check.cover["runs_that_differ_base"]
    for rate in STOP_REF_RATES:
        differ = _shift_zero_check.cover["runs_that_differ"]
        differ_base = _shift_zero_check.cover["runs_that_differ_base"]
        for number, stream in _stop_ref_streams(rate):
            label = f"stop reference {rate} {number}"
            pend, transitions, end = stream.stimulus()
            ts_of = lambda c: 5 + 3 * c  # noqa: E731  distinct value per cycle
            model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
            _receiver_alone_check(label, model, pend, trace, end, ts_of)
            assert model.starts == _lead_oracle(trace), (label, model.starts)
            placements = _start_placements(trace)
            by_start = {f.place_cycle: f for f in frames}
            cover["frames"] += len(stream.plan)
            cover["streams"] += 1
            for index, (cycle, shift) in enumerate(model.shifts):
                cover[f"shift_{shift}_{rate}"] += 1
                place = placements[cycle]
                cover[f"row_{place['row']}"] += 1
                if index and model.shifts[index - 1][1] and cycle in by_start:
                    cover[f"behind_shift_{rate}"] += 1
            got = [(f.data, f.parity_err, f.framing_err, f.brk, f.edge_cycle, f.gap)
                   for f in frames]
            gaps = _gap_flags_sent([item["start_edge"] for item in stream.plan],
                                   8 * stream.frame_bits * stream.period, 8 * stream.period)
            want = [(*item["want"], item["start_edge"], gap)
                    for item, gap in zip(stream.plan, gaps)]
            if got == want and not model.false_starts:
                for item, frame in zip(stream.plan, frames):
                    offset = placements[frame.place_cycle]["placed"] - item["first"]
                    cover[f"placed_{offset}"] += 1
                continue
            wrong = next(k for k in range(len(want)) if k >= len(got) or got[k] != want[k])
            not_as_sent.append(_stop_ref_failure(label, stream, transitions, frames, placements,
                                                 wrong, model))
        cover[f"changed_by_stop_ref_{rate}"] = \
            _shift_zero_check.cover["runs_that_differ"] - differ
        cover[f"changed_against_base_{rate}"] = \
            _shift_zero_check.cover["runs_that_differ_base"] - differ_base
    cover["changed_by_stop_ref"] = _shift_zero_check.cover["runs_that_differ"] - before
    cover["changed_against_base"] = \
        _shift_zero_check.cover["runs_that_differ_base"] - before_base
    cover["not_as_sent"] = len(not_as_sent)
    _stop_ref_check.example = _stop_ref_example_check()
    _stop_ref_check.bound_example = _stop_ref_bound_example_check()
    wanted = [f"{name}_{rate}" for rate in STOP_REF_RATES
              for name in ("shift_1", "shift_2", "behind_shift", "changed_by_stop_ref")] + [
        "row_near_s", "row_later", "changed_against_base"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"stop-reference cases not exercised: {missing} ({dict(cover)})"
    _stop_ref_check.not_as_sent = not_as_sent
    if not defer:
        assert not not_as_sent, "\n".join(not_as_sent)
    return dict(cover)


def _stop_ref_failure(label, stream, transitions, frames, placements, wrong, model):
    """The text for a stop-reference stream whose frame ``wrong`` (index in
    the plan) is not as sent: that frame and the one before it as sent
    (start edge, data, pulse, first tick) and as received (the frame
    started from that start edge up to the next one: data, flags, the
    placement table's row, the cycles of its ticks A, B and E, Y, Z and
    the placement in ticks from A, base, bound and est as ages (ticks
    before E), shift, its S), the frame before's S against the frame's
    first tick, the stream's adoption and increment and its sync
    transitions over the two frames."""
    ticks = stream.ticks
    index_of = {cycle: index for index, cycle in enumerate(ticks)}
    edges = [item["start_edge"] for item in stream.plan] + [NEVER]
    lines = [f"{label}: frame {wrong} not as sent; channel adopts baud_inc "
             f"{stream.cfg.baud_inc} (ACC_W 32) in cycle {stream.adopt}; cycles of sync "
             f"(rx_i transitions one cycle earlier); false starts {model.false_starts}"]
    for number in range(max(0, wrong - 1), wrong + 1):
        item = stream.plan[number]
        text = (f"  frame {number} sent {item['want'][0]:#04x}, start edge {item['start_edge']}, "
                f"first tick {ticks[item['first']]}, high pulse {item['pulse']} (first "
                f"cycle, first cycle after)")
        by_start = {f.place_cycle: f for f in frames}
        window = [cycle for cycle, _ in model.starts if edges[number] <= cycle < edges[number + 1]]
        if not window:
            text += "; no start"
        for cycle in window:
            place = placements[cycle]
            text += (f"; start in cycle {cycle}: row {place['row']}, A {ticks[place['A']]} "
                     f"B {ticks[place['B']]} E {ticks[place['E']]}, from A: Y "
                     f"{place['Y'] - place['A']}, Z {place['Z'] - place['A']}, placed "
                     f"{place['placed'] - place['A']}; base {place['E'] - place['Y']} "
                     f"bound {place['E'] - place['Z']} est {place['est']} shift "
                     f"{place['shift']}; placed {place['placed'] - item['first']} from the "
                     f"sent first tick; ")
            frame = by_start.get(cycle)
            if frame is None:
                later = [c for c, _ in model.starts if c > cycle] + [NEVER]
                text += "false start" if any(cycle < c < later[0] for c in model.false_starts) \
                    else "no record"
                continue
            text += (f"received {frame.data:#04x} parity_err {frame.parity_err} framing_err "
                     f"{frame.framing_err} brk {frame.brk} gap {frame.gap} edge "
                     f"{frame.edge_cycle}")
            refs = [c for c in model.stop_ref_ticks
                    if frame.start_cycle < c <= frame.line_done_cycle]
            if refs and number + 1 < len(stream.plan):
                following = stream.plan[number + 1]["first"]
                text += f"; its S tick {refs[0]}, {index_of[refs[0]] - following} ticks from " \
                        f"the next frame's first tick"
        lines.append(text)
    first = stream.plan[max(0, wrong - 1)]["start_edge"]
    last = stream.plan[wrong + 1]["start_edge"] if wrong + 1 < len(stream.plan) else NEVER
    shown = [(c + 1, level) for c, level in transitions if first <= c + 1 < last]
    lines.append(f"  sync transitions {shown}")
    return "\n".join(lines)


# ------------------------------------------------------------------ findings
# Frames not as sent, or placed outside spec 4.3's margins, that the checks
# below find: (check, text with the stimulus and a per-frame trace). With
# _self_check's ``defer`` they are kept for the caller to fail on, all of
# them; else the first one fails its check.
_FINDINGS = []
_DEFER = [False]
# Receiver states in the traces of _frame_trace.
STATE_LETTERS = "HSDP12BW"


def _finding(check, text):
    """A frame not as sent or outside a margin, found by ``check``: kept
    (_DEFER) or an AssertionError now."""
    if not _DEFER[0]:
        raise AssertionError(f"{check}: {text}")
    _FINDINGS.append((check, text))


def _frame_trace(trace, placements, start_edge, sent, frames, end_edge=NEVER):
    """A per-frame trace for a report, from a per-clock trace (_brute_channel)
    and its placements (_start_placements): the frame sent (its start edge,
    ``sent`` the text of its data and pulse), the tick at or after the edge,
    every start from the edge up to ``end_edge`` (the next frame's start
    edge) with its placement table row, A, B, E, Y and Z as tick cycles,
    est, lead, shift, the placed tick's offset from the edge's first tick,
    and its record (data, flags, edge cycle) or the false start; and the
    tick samples from four ticks
    before the start edge to four after the first start, as cycle:sync with
    the filtered line and the receiver state (STATE_LETTERS: HUNT, START,
    DATA, PARITY, STOP1, STOP2, BREAK_WAIT, LINE_WAIT) in that cycle."""
    ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
    first = bisect_right(ticks, start_edge - 1)
    by_start = {f.place_cycle: f for f in frames}
    text = [f"start edge (sync) {start_edge}, its first tick {ticks[first]}; sent {sent}"]
    starts = [start for start, _ in trace["starts"] if start_edge <= start < end_edge]
    for start in starts:
        place = placements[start]
        cycle_of = {key: ticks[place[key]] for key in "ABEYZ"}
        reserve = f" (start edge in reserve, re-qualified: {place['alt']})" if place["alt"] \
            else ""
        line = (f"start {start}: row {place['row']}, A {cycle_of['A']} B {cycle_of['B']} E "
                f"{cycle_of['E']} Y {cycle_of['Y']} Z {cycle_of['Z']}, est {place['est']} lead "
                f"{place['est'] - FILTER_DELAY} shift {place['shift']}"
                f"{', a long start' if place['long'] else ''}{reserve}, placed "
                f"{place['placed'] - first:+d} ticks from the edge's first tick; ")
        frame = by_start.get(start)
        if frame is not None:
            line += (f"record {frame.data:#04x} parity_err {frame.parity_err} framing_err "
                     f"{frame.framing_err} brk {frame.brk} gap {frame.gap} edge "
                     f"{frame.edge_cycle}")
        else:
            later = [cycle for cycle, _ in trace["starts"] if cycle > start] + [NEVER]
            line += "no record (false start)" if any(
                start < cycle < later[0] for cycle in trace["false_starts"]) else "no record"
        text.append(line)
    if not starts:
        text.append("no start")
    last = placements[starts[0]]["E"] + 5 if starts else first + 12
    begin = max(min([first] + [placements[start]["A"] for start in starts[:1]]) - 4, 0)
    text.append("ticks (cycle:sync line state) " + " ".join(
        f"{cycle}:{trace['sync'][cycle]}{trace['line'][cycle]}"
        f"{STATE_LETTERS[trace['states'][cycle]]}"
        for cycle in ticks[begin:min(last, len(ticks))]))
    return "\n    ".join(text)


# --------------------------------------------------- the seven-sample start bit
# Spec 4.3, "Long start": where the tick period is not a whole number of
# clocks a start bit can hold seven tick samples, and a high pulse under two
# ticks on exactly its third to fifth leaves two low tick samples either
# side of it, so that with data bit 0 high the filter never passes that
# start bit; one of its two low runs is long (spec 4.6) and the long start
# takes the frame, placed for its own start edge. A frame with a
# seven-sample start bit (the pulse on three of its tick samples in a row,
# the first its second, third or fourth) is held to what was sent like any
# other; _SEVEN_SAMPLE counts those decoded as sent, by check.
_SEVEN_SAMPLE = Counter()
# The second, third and fourth tick sample of a start bit (indices from 0):
# where the first of a high pulse's three may lie in a seven-sample start bit.
SEVEN_SAMPLE_PULSE_FIRST = (1, 2, 3)


def _seven_sample_start(ticks, start_edge, bit_end, pulse):
    """Whether a start bit from the clock ``start_edge`` up to the clock
    before ``bit_end`` is spec 4.3's seven-sample start bit: it holds seven
    tick samples and the high pulse ``pulse`` (first cycle, clock samples;
    None: no pulse) covers exactly three of them in a row, the first of them
    its second, third or fourth."""
    if pulse is None:
        return False
    begin, length = pulse
    first = bisect_right(ticks, start_edge - 1)
    samples = [tick for tick in ticks[first:first + 9] if tick < bit_end]
    covered = [k for k, tick in enumerate(samples) if begin <= tick < begin + length]
    return len(samples) == 7 and len(covered) == 3 and covered[2] - covered[0] == 2 \
        and covered[0] in SEVEN_SAMPLE_PULSE_FIRST


def _not_as_sent(check, text, seven_sample):
    """A frame not as sent, found by ``check``: a finding (_finding), which
    names the seven-sample start bit where its start bit is one
    (``seven_sample``)."""
    if seven_sample:
        text += "\n  (its start bit is the seven-sample start bit of spec 4.3, \"Long start\")"
    _finding(check, text)


# The seven-sample start bit at 8.02 clocks a tick (baud_inc 535,532,082 at
# ACC_W 32, adopted in cycle 5, so that the increment counts from cycle 6),
# in the cycles of sync_i (rx_i one cycle earlier at the first flop): an 8N1
# 0xBF whose start bit, from the clock after tick 4818, holds seven tick
# samples, with a high pulse from the clock of its third to that of its
# fifth; (baud_inc, adoption cycle, sync transitions, start edge, data, the
# pulse's first and last cycle, the start bit's tick samples and the first
# of data bit 0, the tick before the edge, end cycle). The filter never
# flips in the start bit, and data bit 0 is high; the low run before the
# pulse (24 clocks) is long, so the long start comes after the pulse's
# first tick, A + 2, placed for the start edge (base 2, to START).
SEVEN_SAMPLE_EXAMPLE = (535_532_082, 5,
                        ((4819, 0), (4843, 1), (4860, 0), (4883, 1), (5268, 0), (5332, 1)),
                        4819, 0xBF, (4843, 4859),
                        (4827, 4835, 4843, 4851, 4859, 4867, 4875, 4883), 4818, 6400)


def _seven_sample_example_check():
    """SEVEN_SAMPLE_EXAMPLE at the channel level: the ticks it names are the
    accumulator's, the start bit holds the seven tick samples named and the
    pulse exactly the third to fifth (_seven_sample_start); both
    implementations agree, the channel against its parts alone too. The
    frame must be as sent (its data, stamped with its own start edge, no
    flag, no false start), taken by one long start with base 2 to START in
    the cycle after the pulse's first tick (spec 4.3: the low run before
    the pulse is long); anything else is a finding. Returns the records
    (data, edge cycle, flags), the starts, the long starts and the false
    starts."""
    from model.ot_types import ChCfg
    inc, adopt, sync, start_edge, data, (pulse_first, pulse_last), named, before, end = \
        SEVEN_SAMPLE_EXAMPLE
    name = "seven-sample example"
    ticks = tick_cycles([(adopt + 1, inc)], end, 32)
    tick_set = set(ticks)
    assert set(named) | {before} <= tick_set, (name, "the example's ticks differ")
    assert [t for t in ticks if before < t < sync[3][0]] == list(named[:-1]) \
        and sync[3] == (named[-1], 1), (name, "the start bit's tick samples differ")
    assert [t for t in named if pulse_first <= t <= pulse_last] == list(named[2:5]) \
        and (pulse_first, pulse_last) == (named[2], named[4]), (name, "the pulse differs")
    pulse = (pulse_first, pulse_last + 1 - pulse_first)
    assert _seven_sample_start(ticks, start_edge, sync[3][0], pulse), name
    cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
    pend = [(adopt, cfg)]
    transitions = [(cycle - 1, level) for cycle, level in sync]
    model = RxModel(8, 32)
    for item in pend:
        model.set_cfg(*item)
    trace, frames = _compare(name, model, pend, transitions, end, 8, lambda c: c)
    _receiver_alone_check(name, model, pend, trace, end, lambda c: c)
    assert model.starts == _lead_oracle(trace), (name, model.starts)
    records = [(f.data, f.edge_cycle, f.parity_err, f.framing_err, f.brk) for f in frames]
    if records != [(data, start_edge, 0, 0, 0)] or model.false_starts \
            or model.long_starts != [(pulse_first + 1, FILTER_DELAY, START)]:
        _not_as_sent(name, f"{name}: {data:#04x} not as sent or not by a long start with base 2 "
                     f"after tick {pulse_first} (long starts {model.long_starts}); channel "
                     f"adopts baud_inc {inc} (ACC_W 32, 8N1) in cycle {adopt}; sync transitions "
                     f"{sync}\n  "
                     + _frame_trace(trace, _start_placements(trace), start_edge,
                                    f"{data:#04x}, high pulse {pulse_first}..{pulse_last}",
                                    frames), True)
    else:
        _SEVEN_SAMPLE[name] += 1
    long_starts = [(cycle, base, STATE_NAMES[state]) for cycle, base, state in model.long_starts]
    return dict(records=records, starts=model.starts, long_starts=long_starts,
                false_starts=model.false_starts)


# The start-bit sweep at START_BIT_SWEEP_RATE: every start edge clock of a
# tick period (its lag before the first tick at or after it, 0..ceil(P)-1)
# and every place in the tick pattern whose start bit holds seven tick
# samples, x every high pulse start 1..ceil(3P) clocks after the edge, x
# every pulse length 1..ceil(2P) clock samples (under two ticks: three tick
# samples only from the first's clock to the third's); once after an idle
# gap of START_BIT_SWEEP_GAP_BITS, once back to back (runs of up to
# START_BIT_SWEEP_RUN_MAX frames, each right behind the one before at the
# nominal rate with a combination for the tick phase it lands on, a clean
# frame right behind the last; the places of a seven-sample start bit,
# which a frame at the nominal rate lands on about once in fifty, only
# after the idle gap). START_BIT_SWEEP_STREAM_FRAMES frames a stream (one
# comparison of the two implementations); the channel against its parts
# alone on every START_BIT_SWEEP_ALONE_EVERY-th stream.
START_BIT_SWEEP_RATE = "p8.02"
START_BIT_SWEEP_GAP_BITS = 2
START_BIT_SWEEP_RUN_MAX = 12
START_BIT_SWEEP_STREAM_FRAMES = 24
START_BIT_SWEEP_ALONE_EVERY = 4


class _StartBitSweepStream:
    """One stream of the start-bit sweep: 8N1 at START_BIT_SWEEP_RATE (or the
    increment ``inc``, ACC_W 32), the channel adopting in cycle ``adopt``;
    frames as the sender at the nominal rate puts them (bit k's edge
    round(8kP + phase) - round(phase) clocks after the start edge, ``phase``
    0 unless set); ``levels`` holds sync, ``plan`` a dict per frame."""

    def __init__(self, adopt, horizon, inc=None):
        from model.ot_types import ChCfg
        inc = inc or MEND_RATES[START_BIT_SWEEP_RATE]
        self.period = (1 << 32) / inc
        self.bit = 8 * self.period
        self.adopt = adopt
        self.cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1,
                         trig_break_en=1, idle_gap=1)
        self.ticks = tick_cycles([(adopt + 1, inc)], horizon, 32)
        self.levels, self.plan = [], []
        # the sender's bit clock against the clock at the start edge, in
        # clocks (0..1): where its bit edges round to the clock
        self.phase = 0.0

    def edges(self, start_edge):
        return [start_edge + round(k * self.bit + self.phase) - round(self.phase)
                for k in range(11)]

    def places(self, start_edge):
        """The keys of the combinations a start edge at ``start_edge`` can
        take: ("short", clocks to its next eight ticks) if its start bit
        holds seven tick samples, then ("lag", its lag)."""
        first = bisect_right(self.ticks, start_edge - 1)
        pattern = tuple(tick - start_edge for tick in self.ticks[first:first + 8])
        keys = [("lag", pattern[0])]
        if sum(clocks < round(self.bit) for clocks in pattern) == 7:
            keys.insert(0, ("short", pattern))
        return keys

    def put(self, start_edge, data, pulse, **facts):
        """A frame from ``start_edge`` with ``pulse`` (first cycle, clock
        samples) of level 1 or None; returns its next start edge (the clock
        of its stop bit's end)."""
        edges = self.edges(start_edge)
        bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
        self.levels += list(zip(edges, bits))
        covered = []
        if pulse is not None:
            begin, length = pulse
            first = bisect_right(self.ticks, start_edge - 1)
            covered = [k for k in range(8) if begin <= self.ticks[first + k] < begin + length]
            assert len(covered) < 3 or (len(covered) == 3 and self.ticks[first + covered[0]]
                                        == begin and self.ticks[first + covered[2]]
                                        == begin + length - 1), (pulse, covered)
            assert begin + length + 1 <= edges[1], (pulse, edges[:2])
            self.levels += [(begin, 1), (begin + length, 0)]
        first = bisect_right(self.ticks, start_edge - 1)
        self.plan.append(dict(start_edge=start_edge, data=data, pulse=pulse, covered=covered,
                              samples=sum(tick < edges[1]
                                          for tick in self.ticks[first:first + 9]),
                              seven_sample=_seven_sample_start(self.ticks, start_edge,
                                                               edges[1], pulse), **facts))
        return edges[10]

    def stimulus(self):
        """(pending copies, rx_i transitions, end cycle: three bit times
        after the last frame's stop bit)."""
        levels = normalize(self.levels)
        end = self.plan[-1]["start_edge"] + round(13 * self.bit)
        return [(self.adopt, self.cfg)], [(c - 1, level) for c, level in levels], end


def _start_bit_sweep_combos():
    """The keys (_StartBitSweepStream.places) of the start-bit sweep with
    their (pulse start offset, length) combinations, in order."""
    inc = MEND_RATES[START_BIT_SWEEP_RATE]
    gap = -(-(1 << 32) // inc)
    three = -(-3 * (1 << 32) // inc)
    longest = -(-2 * (1 << 32) // inc)
    probe = _StartBitSweepStream(0, 4000 + 60 * gap * 8)
    shorts = sorted({key for edge in range(2000, 2000 + 60 * gap)
                     for key in probe.places(edge) if key[0] == "short"})
    pairs = [(offset, length) for offset in range(1, three + 1)
             for length in range(1, longest + 1)]
    return [("lag", lag) for lag in range(gap)] + shorts, pairs


def _start_bit_sweep_streams(rng):
    """The streams of the start-bit sweep, each as (pass,
    _StartBitSweepStream): the idle-gap pass, then the back-to-back pass
    (_start_bit_sweep_combos)."""
    keys, pairs = _start_bit_sweep_combos()
    for which in ("gap", "behind"):
        left = {key: list(pairs) for key in keys if which == "gap" or key[0] == "lag"}
        count = 0
        # frames of up to 13 bits with the gap, a scan of up to 50 ticks each
        horizon = (START_BIT_SWEEP_STREAM_FRAMES + 2 * START_BIT_SWEEP_RUN_MAX + 4) * 1300
        while any(left.values()):
            stream = _StartBitSweepStream(rng.randint(0, 5), horizon)
            yield which, _start_bit_sweep_fill(stream, which, left, rng, count)
            count += len(stream.plan)


def _start_bit_sweep_fill(stream, which, left, rng, number):
    """Fills ``stream`` with START_BIT_SWEEP_STREAM_FRAMES frames or more (a
    back-to-back run is not cut) from the combinations ``left`` (popped).
    Data random, data bit 0 alternately 1 and 0 by frame number."""
    gap = round(START_BIT_SWEEP_GAP_BITS * stream.bit)
    earliest = 3 * round(stream.bit) + stream.adopt + 8

    def data_for(index):
        return rng.getrandbits(8) & 0xFE | index % 2

    def scan(test):
        for edge in range(earliest, earliest + 200 * 16):
            if test(edge):
                return edge
        raise AssertionError(f"start-bit sweep: no place from cycle {earliest}")

    while len(stream.plan) < START_BIT_SWEEP_STREAM_FRAMES and any(left.values()):
        if which == "gap":
            edge = scan(lambda e: any(left.get(key) for key in stream.places(e)))
            key = next(key for key in stream.places(edge) if left.get(key))
            offset, length = left[key].pop(0)
            after = stream.put(edge, data_for(number + len(stream.plan)),
                               (edge + offset, length), key=key, which=which)
            earliest = after + gap
            continue
        # a run: a clean frame whose next start edge lands on a place left
        lead = scan(lambda e: any(left.get(key) for key in stream.places(
            stream.edges(e)[10])))
        edge = stream.put(lead, data_for(number + len(stream.plan)), None, key=None,
                          which="run lead")
        run = 0
        while run < START_BIT_SWEEP_RUN_MAX:
            key = next((key for key in stream.places(edge) if left.get(key)), None)
            if key is None:
                break
            offset, length = left[key].pop(0)
            edge = stream.put(edge, data_for(number + len(stream.plan)),
                              (edge + offset, length), key=key, which=which)
            run += 1
        earliest = stream.put(edge, data_for(number + len(stream.plan)), None, key=None,
                              which="run end") + gap
    return stream


def _gap_flags_sent(start_edges, frame_clocks, bit_clocks):
    """The gap flag of each frame sent at idle_gap 1 (spec 4.3 "Idle gap",
    6.1), reckoned from the sender: set for a stream's first frame and for a
    frame behind an idle line of a bit time or more (its start edge
    ``frame_clocks + bit_clocks`` or more after the one before), clear for
    one right behind another. The streams that use it put frames back to
    back or behind two idle bits or more, where the receiver's count (ticks
    in HUNT on a high filtered line up to where a clean start bit's flip
    would come) is well under or well over eight ticks, whatever a pulse
    in the start bit does to the flip."""
    return [int(index == 0 or edge - start_edges[index - 1] >= frame_clocks + bit_clocks)
            for index, edge in enumerate(start_edges)]


def _frames_by_plan(plan, frames, model):
    """The records of each frame sent: those whose HUNT->START cycle lies
    from its start edge up to the next frame's; and the false starts
    there."""
    edges = [item["start_edge"] for item in plan] + [NEVER]
    out = []
    for index in range(len(plan)):
        low, high = edges[index], edges[index + 1]
        out.append(([f for f in frames if low <= f.start_cycle < high],
                    [c for c in model.false_starts if low <= c < high]))
    return out


def _start_bit_sweep_check():
    """The start-bit sweep (_start_bit_sweep_streams): both implementations
    agree on every stream (_compare, the channel against its parts alone on
    some, every lead the placement table's), and every frame is as sent:
    one record, its data, no error flag, the gap flag of the sender's idle
    line (_gap_flags_sent), stamped with its own start edge, no false
    start; a seven-sample start bit too (spec 4.3, "Long start"). Frames not
    as sent are findings (_not_as_sent), each with its trace (_frame_trace).
    Must exercise both passes and, after the idle gap, start bits of seven
    tick samples with the pulse on the third to fifth of them (from the
    third's clock to the fifth's) and data bit 0 high and low, decoded as
    sent, the ones with data bit 0 high by a long start. Returns the counts:
    frames by pass, placements from the edge's first tick, seven-sample
    start bits by data bit 0, long starts by base, and frames not as sent by
    (pass, tick samples covered)."""
    import random
    rng = random.Random("rx-model-self-check-start-bit-sweep")
    cover = Counter()
    for number, (which, stream) in enumerate(_start_bit_sweep_streams(rng)):
        label = f"start-bit sweep {which} {number}"
        pend, transitions, end = stream.stimulus()
        ts_of = lambda c: 7 + 3 * c  # noqa: E731  distinct value per cycle
        model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
        if number % START_BIT_SWEEP_ALONE_EVERY == 0:
            _receiver_alone_check(label, model, pend, trace, end, ts_of)
        assert model.starts == _lead_oracle(trace), (label, model.starts)
        placements = _start_placements(trace)
        cover["streams"] += 1
        received = _frames_by_plan(stream.plan, frames, model)
        gaps = _gap_flags_sent([item["start_edge"] for item in stream.plan], 10 * stream.bit,
                               stream.bit)
        ticks = stream.ticks
        for index, (item, (got, false_starts), gap) in enumerate(
                zip(stream.plan, received, gaps)):
            cover[f"frames_{item['which']}"] += 1
            exact = item["samples"] == 7 and item["covered"] == [2, 3, 4]
            cover[f"short_exact_{item['which']}_bit0_{item['data'] & 1}"] += exact
            cover[f"seven_sample_{item['which']}_bit0_{item['data'] & 1}"] += \
                item["seven_sample"]
            fields = [(f.data, f.parity_err, f.framing_err, f.brk, f.edge_cycle, f.gap)
                      for f in got]
            if fields == [(item["data"], 0, 0, 0, item["start_edge"], gap)] \
                    and not false_starts:
                place = placements[got[0].place_cycle]
                offset = place["placed"] - bisect_right(ticks, item["start_edge"] - 1)
                cover[f"placed_{offset}".replace("-", "minus")] += 1
                if place["long"]:
                    cover[f"long_start_base_{place['est']}"] += 1
                    cover[f"short_exact_long_{item['which']}_bit0_{item['data'] & 1}"] += exact
                cover[f"short_exact_as_sent_{item['which']}_bit0_{item['data'] & 1}"] += exact
                _SEVEN_SAMPLE["start-bit sweep"] += item["seven_sample"]
                continue
            cover[f"not_as_sent_{item['which']}_{tuple(item['covered'])}"] += 1
            cover["not_as_sent"] += 1
            cover["not_as_sent_seven_sample"] += item["seven_sample"]
            nxt = stream.plan[index + 1]["start_edge"] if index + 1 < len(stream.plan) \
                else NEVER
            texts = []
            for back in (index - 1, index):
                if back < 0:
                    continue
                sent = stream.plan[back]
                texts.append(_frame_trace(
                    trace, placements, sent["start_edge"],
                    f"{sent['data']:#04x} ({sent['which']}, {sent['samples']} tick samples "
                    f"in its start bit), high pulse (first cycle, clock samples) "
                    f"{sent['pulse']} on its tick samples {sent['covered']}", frames,
                    stream.plan[back + 1]["start_edge"] if back < index else nxt))
            _not_as_sent("start-bit sweep", f"{label}: frame {index} not as sent; channel "
                         f"adopts baud_inc {stream.cfg.baud_inc} (ACC_W 32, 8N1) in cycle "
                         f"{stream.adopt}; cycles of sync (rx_i one cycle earlier)\n  "
                         + "\n  ".join(texts), item["seven_sample"])
    wanted = ["frames_gap", "frames_behind", "short_exact_gap_bit0_0",
              "short_exact_gap_bit0_1", "short_exact_long_gap_bit0_1"]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"start-bit sweep cases not exercised: {missing} ({dict(cover)})"
    # with data bit 0 high only the long start takes such a frame
    for which in ("gap", "behind"):
        assert cover[f"short_exact_long_{which}_bit0_1"] == \
            cover[f"short_exact_as_sent_{which}_bit0_1"], (
                "start-bit sweep: a seven-sample start bit with data bit 0 high taken without "
                f"a long start ({dict(cover)})")
    return dict(cover)


# A low pulse on the idle line, then a high level on exactly three tick
# samples and a start edge (spec 4.3's margins: a pulse on an idle line less
# than three ticks before a start edge counts as that frame's pulse, placed
# -3..0; the pulse is under two ticks, never long (spec 4.6), so that the
# frame starts on the flip, not on a long start): at each of these rates an
# 8N1 0x3C whose start edge comes on the clock after a high level on
# exactly three tick samples (from the first's clock to the third's),
# behind a low pulse under two ticks on the two tick samples before them
# (from the first's clock to the clock before the third high one); the
# edge lock keeps the pulse's edge. (rate, data.)
IDLE_THREE_HIGH_CASES = (("p2.1", 0x3C), ("p2.55", 0x3C), ("p3.3", 0x3C), ("p8.02", 0x3C),
                         ("p9.44", 0x3C), ("p54.254", 0x3C))


def _idle_three_high_check():
    """IDLE_THREE_HIGH_CASES: both implementations agree, and each frame is
    as sent, started on the flip (no long start) and placed within
    IDLE_PULSE_OFFSETS of its first tick; a frame not so is a finding with
    its trace. Returns per case the record (data, framing_err, parity_err,
    edge cycle) and the placement's offset."""
    from model.ot_types import ChCfg
    out = {}
    for rate, data in IDLE_THREE_HIGH_CASES:
        inc = _rate_inc(rate)
        adopt, period = 5, (1 << 32) / inc
        bit = 8 * period
        ticks = tick_cycles([(adopt + 1, inc)], int(24 * bit) + 400, 32)
        first = bisect_right(ticks, round(3 * bit) + 40)
        while ticks[first + 2] - ticks[first] >= 2 * period:
            first += 1          # the pulse under two ticks
        begin, rise = ticks[first], ticks[first + 2]
        start_edge = ticks[first + 4] + 1
        bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
        levels = normalize([(begin, 0), (rise, 1)] + [
            (start_edge + round(k * bit), level) for k, level in enumerate(bits)])
        cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
        pend = [(adopt, cfg)]
        transitions = [(c - 1, level) for c, level in levels]
        end = start_edge + round(12 * bit)
        label = f"idle pulse, three high tick samples {rate}"
        model = RxModel(8, 32)
        model.set_cfg(*pend[0])
        trace, frames = _compare(label, model, pend, transitions, end, 8, lambda c: c)
        _receiver_alone_check(label, model, pend, trace, end, lambda c: c)
        assert model.starts == _lead_oracle(trace), (label, model.starts)
        placements = _start_placements(trace)
        offsets = [placements[f.place_cycle]["placed"] - bisect_right(ticks, start_edge - 1)
                   for f in frames]
        out[rate] = dict(records=[(f.data, f.framing_err, f.parity_err, f.edge_cycle)
                                  for f in frames], placed=offsets)
        if [(f.data, f.parity_err, f.framing_err, f.brk) for f in frames] == [(data, 0, 0, 0)] \
                and not model.false_starts and offsets[0] in IDLE_PULSE_OFFSETS \
                and not model.long_starts:
            continue
        _finding("idle pulse, three high tick samples", f"{label}: the frame not as sent, "
                 f"placed outside {IDLE_PULSE_OFFSETS} or taken by a long start "
                 f"{model.long_starts}; channel adopts baud_inc {inc} (ACC_W 32, "
                 f"8N1) in cycle {adopt}; sync transitions {levels[:4]}...; cycles of sync "
                 f"(rx_i one cycle earlier); low pulse {begin}..{rise - 1} ({rise - begin} "
                 f"clocks, 2P {2 * period:.2f}), high {rise}..{start_edge - 1} on ticks "
                 f"{ticks[first + 2:first + 5]}\n  "
                 + _frame_trace(trace, placements, start_edge, f"{data:#04x}", frames))
    return out


# ------------------------------------------------------------ the long start
# Tick periods of the long-start checks (spec 4.3, "Long start"; 4.6): under
# three clocks, where the low run before a pulse on a seven-sample start
# bit's third to fifth tick samples may not be long and the run after it is
# (its start, the pulse's end, is the next edge: lbase 2 with age 7, the
# start edge in reserve, turned to it by the re-qualification, which reads
# data bit 0), and 8.02 and 9.44 clocks, where the run before it always is
# (lbase 2, to START). Increments at ACC_W 32.
LONG_START_RATES = {"p2.05": round((1 << 32) / 2.05), "p2.1": round((1 << 32) / 2.1),
                    "p2.2": round((1 << 32) / 2.2),
                    "p2.55": round((1 << 32) / 2.55), "p2.6": round((1 << 32) / 2.6),
                    "p8.02": 535_532_082, "p9.44": 454_975_349}
# Frames with a seven-sample start bit per rate, pass (behind an idle gap,
# back to back behind a clean frame) and data bit 0.
SEVEN_SAMPLE_CASES = 4
# The rates of LONG_START_RATES at which a sender at the nominal rate puts
# seven-sample start bits whose low run before the pulse is not long (at
# 2.2, 2.55 and 2.6 clocks it always is): behind a clean stop bit the long
# start with the start edge in reserve, turned to it.
SEVEN_SAMPLE_RESERVE_RATES = ("p2.05", "p2.1")
SEVEN_SAMPLE_GAP_BITS = 2
SEVEN_SAMPLE_PHASES = tuple(k / 10 for k in range(10))
SEVEN_SAMPLE_SCAN_BITS = 60


def _rate_inc(rate):
    """The ACC_W 32 increment of a named tick period."""
    return LONG_START_RATES.get(rate) or MEND_RATES.get(rate) or STOP_PULSE_RATES[rate]


def _seven_sample_pulse(stream, edge):
    """For a start edge at ``edge`` of ``stream`` (_StartBitSweepStream):
    the high pulse (first cycle, clock samples) from the clock of the start
    bit's third tick sample to that of its fifth, if the start bit holds
    seven tick samples and that pulse is under two ticks (at most ceil(2P)
    clock samples, spec 4.2) and ends two clocks or more before data bit 0;
    else None."""
    edges = stream.edges(edge)
    first = bisect_right(stream.ticks, edge - 1)
    samples = stream.ticks[first:first + 8]
    if len(samples) < 8:
        return None
    pulse = (samples[2], samples[4] + 1 - samples[2])
    longest = -(-(2 << 32) // stream.cfg.baud_inc)
    if pulse[1] <= longest and pulse[0] + pulse[1] + 1 <= edges[1] \
            and _seven_sample_start(stream.ticks, edge, edges[1], pulse):
        return pulse
    return None


def _seven_sample_streams(rate, rng):
    """The streams of _seven_sample_check at ``rate``: per pass ("gap":
    behind an idle gap of SEVEN_SAMPLE_GAP_BITS; "behind": right behind a
    clean frame, a clean frame right behind it) one _StartBitSweepStream
    with SEVEN_SAMPLE_CASES frames of each data bit 0 whose start bit is a
    seven-sample start bit with the pulse on its third to fifth tick
    samples (_seven_sample_pulse), at the places the sender at the nominal
    rate next reaches, its bit clock at a phase of SEVEN_SAMPLE_PHASES
    against the clock (a start bit is floor(8P) or ceil(8P) clocks as
    that phase falls); under three clocks a tick half of them with the low
    run before the pulse not long; data random otherwise."""
    inc = _rate_inc(rate)
    period = (1 << 32) / inc
    count = 2 * SEVEN_SAMPLE_CASES
    # three frames of ten bits and the gap per case, and the scans
    horizon = int(count * (34 + 8 * SEVEN_SAMPLE_GAP_BITS) * 8 * period) + 200_000
    for which in ("gap", "behind"):
        stream = _StartBitSweepStream(rng.randint(0, 5), horizon, inc)
        gap = round(SEVEN_SAMPLE_GAP_BITS * stream.bit)
        earliest = 3 * round(stream.bit) + stream.adopt + 8
        for number in range(count):
            data = rng.getrandbits(8) & 0xFE | number % 2
            # under three clocks a tick, every other case of each data bit 0
            # with the low run before the pulse not long (spec 4.6), where
            # the sender reaches one within SEVEN_SAMPLE_SCAN_BITS
            first_long = period >= 3 or (number // 2) % 2 == 0

            def place(edge, first_long=None):
                """(the frame's phase, the lead frame's) for a frame from
                ``edge`` (behind: the lead frame's start edge), or None."""
                for lead_phase in SEVEN_SAMPLE_PHASES if which == "behind" else (0.0,):
                    stream.phase = lead_phase
                    own = stream.edges(edge)[10] if which == "behind" else edge
                    for phase in SEVEN_SAMPLE_PHASES:
                        stream.phase = phase
                        pulse = _seven_sample_pulse(stream, own)
                        # the run from the start edge to the clock before the pulse
                        if pulse is not None and first_long in (
                                None, (pulse[0] - 1 - own) * inc >= 2 << 32):
                            return phase, lead_phase
                return None

            edge = earliest
            while place(edge, first_long) is None \
                    and edge < earliest + SEVEN_SAMPLE_SCAN_BITS * stream.bit:
                edge += 1
            if place(edge, first_long) is None:
                edge = earliest
                while place(edge) is None:
                    edge += 1
                    assert edge < horizon - 20 * stream.bit, (rate, which, "no place left")
            phase, lead_phase = place(edge)
            if which == "behind":
                stream.phase = lead_phase
                edge = stream.put(edge, rng.getrandbits(8), None, which="run lead")
            stream.phase = phase
            after = stream.put(edge, data, _seven_sample_pulse(stream, edge), which=which)
            if which == "behind":
                after = stream.put(after, rng.getrandbits(8), None, which="run end")
            earliest = after + gap
        yield which, stream


def _seven_sample_check():
    """Spec 4.3, "Long start": at every rate of LONG_START_RATES, 8N1 frames
    whose start bit holds seven tick samples with a high pulse under two
    ticks on exactly its third to fifth, data bit 0 high and low, behind an
    idle gap and back to back behind a clean frame (_seven_sample_streams).
    Both implementations agree (the channel against its parts alone too,
    every lead the placement table's), and every frame sent is as sent: one
    record, its data, no error flag, the gap flag of the sender's idle line
    (_gap_flags_sent), stamped with its own start edge, no false start. A
    frame with data bit 0 high must come of a long start (the filter never
    passes its start bit), placed for its own start edge: lbase 2 to START
    where the low run before the pulse is long; where only the run after it
    is, lbase 2 with the start edge five ticks before the pulse's end, kept
    in reserve, its re-qualification reading data bit 0 high and turning it
    to DATA placed for that edge (spec 4.3, "Which edge Y is"). Frames
    otherwise are findings with
    their cycles (_frame_trace). Then the long start deferred by an
    adoption cycle, or not adopted in at all (_long_adopt_check). Returns
    the counts: frames by rate, pass,
    data bit 0 and how each started (the flip, or a long start by lbase and
    the outcome of a start edge kept in reserve)."""
    import random
    rng = random.Random("rx-model-self-check-seven-sample")
    cover = Counter()
    firsts = {}
    for rate in LONG_START_RATES:
        for which, stream in _seven_sample_streams(rate, rng):
            label = f"seven-sample start bit {rate} {which}"
            pend, transitions, end = stream.stimulus()
            ts_of = lambda c: 11 + 3 * c  # noqa: E731  distinct value per cycle
            model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
            _receiver_alone_check(label, model, pend, trace, end, ts_of)
            assert model.starts == _lead_oracle(trace), (label, model.starts)
            placements = _start_placements(trace)
            received = _frames_by_plan(stream.plan, frames, model)
            gaps = _gap_flags_sent([item["start_edge"] for item in stream.plan],
                                   10 * stream.bit, stream.bit)
            for index, (item, (got, false_starts), gap) in enumerate(
                    zip(stream.plan, received, gaps)):
                fields = [(f.data, f.parity_err, f.framing_err, f.brk, f.edge_cycle, f.gap)
                          for f in got]
                as_sent = fields == [(item["data"], 0, 0, 0, item["start_edge"], gap)] \
                    and not false_starts
                what = "not as sent"
                if as_sent and item["pulse"] is None:
                    cover[f"clean_{item['which']}"] += 1
                    continue
                if as_sent:
                    place = placements[got[0].place_cycle]
                    offset = place["placed"] - bisect_right(stream.ticks,
                                                            item["start_edge"] - 1)
                    kind = f"long_base_{place['start_est']}" if place["long"] else "flip"
                    if place["alt"]:
                        kind += f"_alt_{place['alt']}"
                    bit0 = item["data"] & 1
                    cover[f"{rate}_{which}_bit0_{bit0}_{kind}"] += 1
                    cover[f"placed_{offset}".replace("-", "minus")] += 1
                    if place["long"]:
                        firsts.setdefault((rate, which, bit0, kind), []).append(
                            (stream, index, got[0].place_cycle))
                    if not bit0 or (place["long"] and offset == 0):
                        _SEVEN_SAMPLE["seven-sample start bit"] += item["seven_sample"]
                        continue
                    what = f"as sent but not by a long start for its start edge ({kind}, " \
                        f"placed {offset:+d} ticks from its first tick)"
                cover["not_as_sent"] += 1
                texts = [_frame_trace(
                    trace, placements, sent["start_edge"],
                    f"{sent['data']:#04x} ({sent['which']}), high pulse (first cycle, clock "
                    f"samples) {sent['pulse']} on its tick samples {sent['covered']}", frames,
                    stream.plan[back + 1]["start_edge"] if back + 1 < len(stream.plan)
                    else NEVER)
                    for back, sent in ((back, stream.plan[back])
                                       for back in (index - 1, index) if back >= 0)]
                _not_as_sent("seven-sample start bit", f"{label}: frame {index} {what}; "
                             f"channel adopts baud_inc {stream.cfg.baud_inc} (ACC_W 32, 8N1) "
                             f"in cycle {stream.adopt}; cycles of sync (rx_i one cycle "
                             f"earlier)\n  " + "\n  ".join(texts), item["seven_sample"])
    wanted = [f"{rate}_{which}_bit0_1_long_base_2" for rate in LONG_START_RATES
              for which in ("gap", "behind")]
    wanted += [f"{rate}_{which}_bit0_1_long_base_2_alt_A" for rate in SEVEN_SAMPLE_RESERVE_RATES
               for which in ("gap", "behind")]
    wanted += [name for name in ("clean_run lead", "clean_run end")]
    missing = [name for name in wanted if not cover[name]]
    if not cover["not_as_sent"]:
        assert not missing, f"seven-sample cases not exercised: {missing} ({dict(cover)})"
    for rate in LONG_START_RATES:
        for which in ("gap", "behind"):
            for bit0 in (0, 1):
                cases = sum(count for name, count in cover.items()
                            if name.startswith(f"{rate}_{which}_bit0_{bit0}_"))
                assert cases + cover["not_as_sent"] >= SEVEN_SAMPLE_CASES, (
                    rate, which, bit0, dict(cover))
    cover.update(_long_adopt_check(firsts))
    return dict(cover)


def _long_adopt_check(firsts):
    """Spec 4.3, "Long start" and "Deferred start", 2.3: the first case
    with data bit 0 high of 8.02 clocks a tick (lbase 2, to START) and of
    SEVEN_SAMPLE_RESERVE_RATES (lbase 2 with the start edge in reserve,
    turned to it by the re-qualification) (``firsts``: (rate, pass, data
    bit 0, kind) -> [(stream, frame index, long start cycle)]), each rerun
    over adoptions (_long_over_adoptions). Returns the counts."""
    cover = Counter()
    groups = ([("p8.02", which, 1, "long_base_2") for which in ("gap", "behind")],
              [(rate, which, 1, "long_base_2_alt_A") for rate in SEVEN_SAMPLE_RESERVE_RATES
               for which in ("gap", "behind")])
    for keys in groups:
        cases = [(key, case) for key in keys for case in firsts.get(key, ())]
        assert cases, ("long start over an adoption: no case", keys)
        key, (stream, _, hold) = cases[0]
        pend, transitions, end = stream.stimulus()
        label = f"long start over an adoption {key[0]} {key[1]} {key[3]}"
        _long_over_adoptions(label, pend, transitions, end, stream.ticks, hold, cover)
    return cover


def _long_over_adoptions(label, pend, transitions, end, ticks, hold, cover):
    """Spec 4.3, "Long start" and "Deferred start", 2.3: the stimulus
    (``pend``, ``transitions``, ``end``, ``ticks`` the channel's) with a
    long start placed in cycle ``hold``, rerun with further pending copies,
    each changing the settings (trig_parity_en), from that cycle on: one,
    two, and (to START) one a cycle up to the cycle before its
    re-qualification tick. A long start to START is deferred by the first
    adoption: placed there (the same long start, the same start edge kept
    in reserve or not and the same outcome of its re-qualification,
    timestamp, gap flag and samples, whatever ticks the adoption cycles
    hold), the frame starting in the first cycle after the adoptions, or
    straight to DATA on its re-qualification tick if that comes first (a
    start edge in reserve turned there too, in the deferral). A long start
    to DATA is no idle point: no adoption there, the frame as before, the
    copy adopted later. Both implementations agree. With the channel
    adopting enable 0 in the long start's cycle and its settings back two
    cycles later, where no tick follows the long start's cycle (or where it
    keeps its start edge in reserve, whatever ticks come): the deferred
    start is dropped in the disabled cycle, its frame lost (no record
    stamped with its start edge; the filter never passes that start bit),
    a start edge in reserve cleared there, the frames and long starts
    before it as before. Counts in ``cover`` the deferred long starts (by
    lbase, the outcome of a start edge in reserve and the adoptions), the
    long starts to DATA no adoption held and the disabled cycles that
    dropped one; anything else is a finding."""
    ts_of = lambda c: 11 + 3 * c  # noqa: E731  distinct value per cycle
    model, _, frames = _model_run(label, pend, transitions, end, ts_of)
    (_, base, entered), = [item for item in model.long_starts if item[0] == hold]
    alts = [item for item in model.long_alts if item[0] == hold]
    tag = f"base_{base}" + (f"_alt_{alts[0][2]}" if alts else "")
    plain = [f for f in frames if f.place_cycle == hold][0]

    def fields(frame):
        return (frame.data, frame.parity_err, frame.framing_err, frame.brk, frame.ts,
                frame.gap, frame.place_cycle, frame.stop_tick_cycle, frame.done_cycle)
    want = [fields(f) for f in frames]
    requal = None
    counts = (1, 2)
    if entered == START:
        requal = ticks[_sample_tick_index(ticks, hold, base - FILTER_DELAY, 0)]
        counts = (1, 2, requal - hold)
    for count in counts:
        copies, other = [], copy.deepcopy(pend[0][1])
        for number in range(count):
            other = copy.deepcopy(other)
            other.trig_parity_en ^= 1
            copies.append((hold + number, other))
        pend_held = pend + copies
        name = "to_requal" if count == counts[-1] and requal is not None else str(count)
        case = f"{label}, {count} adoption{'s' if count > 1 else ''}"
        held = RxModel(8, 32)
        for copy_item in pend_held:
            held.set_cfg(*copy_item)
        _, held_frames = _compare(case, held, pend_held, transitions, end, 8, ts_of)
        got = [fields(f) for f in held_frames]
        if entered == DATA:
            # no idle point: nothing adopted there, the frame as before
            ok = got == want and hold not in held.adopt_cycles \
                and held.long_starts == model.long_starts and held.long_alts == model.long_alts \
                and hold in held.firm_cycles and not held.defers \
                and [f.start_cycle for f in held_frames] == [f.start_cycle for f in frames]
            if ok:
                cover[f"long_to_data_not_adopted_{tag}_{name}"] += 1
            else:
                _finding("long start over an adoption", f"{case}: a long start to DATA "
                         f"in cycle {hold}: adoptions {held.adopt_cycles}, deferred "
                         f"{held.defers}, long starts {held.long_starts} against "
                         f"{model.long_starts}; frames {got} against {want}")
            continue
        adopted = held.adopt_cycles[held.adopt_cycles.index(hold):][:count] \
            if hold in held.adopt_cycles else []
        first_free = hold + count
        start = min(first_free, requal)
        moved = [f for f in held_frames if f.place_cycle == hold]
        ok = (got == want and held.long_starts == model.long_starts
              and held.long_alts == model.long_alts
              and adopted == list(range(hold, hold + count)) and len(moved) == 1
              and moved[0].start_cycle == start
              and len(held.defers) == 1 and held.defers[0]["place"] == hold
              and held.defers[0]["how"] == ("DATA" if start == requal else "START"))
        if ok:
            ticks_held = sum(1 for t in ticks if hold < t < start)
            cover[f"adoption_deferred_long_{tag}_{name}"] += 1
            cover["deferred_long_held_ticks"] += ticks_held
            cover["deferred_long_start_tick"] += held.defers[0]["start_tick"]
        else:
            _finding("long start over an adoption", f"{case}: the adoptions from cycle "
                     f"{hold} ({adopted}) moved more than its start to cycle {start}: "
                     f"long starts {held.long_starts} against {model.long_starts}; start "
                     f"edge in reserve {held.long_alts} against {model.long_alts}; "
                     f"deferred {held.defers}; frames (data, flags, ts, gap, place, first "
                     f"stop sample tick, done) {got} against {want}, started in "
                     f"{[f.start_cycle for f in moved]}")
    if entered == DATA or (not alts and set(range(hold + 1, hold + 4)) & set(ticks)):
        return
    # Dropped in a cycle without enable (spec 4.3, "Deferred start"):
    # adopted disabled in the long start's cycle, which defers it, enabled
    # again two cycles later; the first disabled cycle clears defer, and
    # long_alt with it (neither START nor a deferral pending).
    off = copy.deepcopy(pend[0][1])
    off.enable = 0
    pend_off = pend + [(hold, off), (hold + 2, copy.deepcopy(pend[0][1]))]
    held = RxModel(8, 32)
    for copy_item in pend_off:
        held.set_cfg(*copy_item)
    _, held_frames = _compare(label + ", enable 0 between", held, pend_off, transitions,
                              end, 8, ts_of)
    want_long = [item for item in model.long_starts if item[0] <= hold]
    got_long = [item for item in held.long_starts if item[0] <= hold + 3]
    want_frames = [fields(f) for f in frames if f.done_cycle < hold]
    got_frames = [fields(f) for f in held_frames if f.done_cycle < hold]
    stamped = [fields(f) for f in held_frames if f.ts == plain.ts]
    dropped_by = [item for item in held.defers if item["place"] == hold]
    got_alts = [item for item in held.long_alts if item[0] == hold]
    if got_frames != want_frames or got_long != want_long or stamped \
            or [item["how"] for item in dropped_by] != ["disabled"] \
            or got_alts != ([(hold, hold + 1, "dropped")] if alts else []):
        _finding("long start over an adoption", f"{label}: disabled in cycles {hold + 1} "
                 f"and {hold + 2}: long starts up to cycle {hold + 3} {got_long} against "
                 f"{want_long}; frames before cycle {hold} {got_frames} against {want_frames}; "
                 f"frames stamped with the lost frame's start edge {stamped}; deferred "
                 f"{held.defers}; start edge in reserve {got_alts}")
    else:
        cover[f"enable_0_dropped_deferred_long_{tag}"] += 1


# The deferred start (spec 4.3 HUNT, "Deferred start"; 2.3): tick periods,
# streams per period (each with its own order of the kinds), items per
# stream (two 8N1 frames, then a low runt on the idle line that the filter
# passes and the re-qualification refuses), the runt's tick samples, and
# the idle gap between items in bits.
DEFER_RATES = ("p2", "p3.3", "p8.02")
DEFER_STREAMS = 2
DEFER_ITEMS = 21
DEFER_RUNT_SAMPLES = (4,)
DEFER_GAP_BITS = 3
# How long the adoptions from the cycle W of a start go on: k cycles (W to
# W + k - 1), to the cycle before its re-qualification tick T (the start
# then to START in T - 1... or on T itself when T - 1 is W), through T - 1
# (the re-qualification taken in HUNT), through T - 1 with one more copy
# pending from T (no idle point: not adopted there), and up to the first
# tick after W + 1 (a tick counted in the start cycle).
DEFER_KINDS = ("hold_1", "hold_2", "hold_3", "to_before_requal", "to_requal",
               "over_requal", "tick_in_start")


def _defer_stream(rng, rate):
    """An 8N1 stream at ``rate`` (_StartBitSweepStream, ACC_W 32): DEFER_ITEMS
    items, every third a low runt on the idle line over DEFER_RUNT_SAMPLES
    tick samples (the filter passes it, the re-qualification reads high: a
    false start), the others frames of random data, DEFER_GAP_BITS of idle
    line between them. ``plan`` holds per item its start edge and data
    (None for a runt)."""
    inc = _rate_inc(rate)
    period = (1 << 32) / inc
    horizon = int(DEFER_ITEMS * (10 + DEFER_GAP_BITS + 2) * 8 * period) + 4000
    stream = _StartBitSweepStream(rng.randint(0, 5), horizon, inc)
    gap = round(DEFER_GAP_BITS * stream.bit)
    edge = 3 * round(stream.bit) + stream.adopt + 8
    for number in range(DEFER_ITEMS):
        if number % 3 == 2:
            first = bisect_right(stream.ticks, edge - 1)
            samples = rng.choice(DEFER_RUNT_SAMPLES)
            rise = stream.ticks[first + samples - 1] + 1
            stream.levels += [(edge, 0), (rise, 1)]
            stream.plan.append(dict(start_edge=edge, data=None, pulse=None, runt=samples))
            edge = rise + gap
        else:
            edge = stream.put(edge, rng.getrandbits(8), None, which="frame") + gap
    return stream


def _defer_copies(cfg, cycles):
    """Pending copies in ``cycles``, each changing the settings from the one
    before (trig_parity_en, which moves no sample), starting from ``cfg``."""
    out, other = [], cfg
    for cycle in cycles:
        other = copy.deepcopy(other)
        other.trig_parity_en ^= 1
        out.append((cycle, other))
    return out


def _defer_check():
    """Spec 4.3 (HUNT, "Deferred start") and 2.3 at OVERSAMPLE 8: on the
    streams of _defer_stream, every start of a plain run (a frame's, or a
    runt's refused by its re-qualification) held by adoptions that change
    the settings (_defer_copies) from its cycle W on, as DEFER_KINDS says,
    a kind per start in turn. Both implementations agree (_compare, the
    channel against its parts alone, every lead the placement table's for
    its cycle W), and against the plain run: every frame the same (data,
    flags, timestamp, gap flag, its samples and completion on the same
    cycles), placed in W, the false starts on the same cycles; the frame
    started in the first cycle without an adoption (to START) or on its
    re-qualification tick T if that comes first (to DATA, or there the
    false start), T no idle point (a copy pending there is not adopted
    there), every adoption before it in its cycle. Then per rate one frame
    deferred over an arm (ts_clear from W + 1: dropped as in the plain run
    with that arm) and one whose channel adopts enable 0 in W + 1 (the
    deferred start dropped there, no record with its start edge). Returns
    the counts: starts by kind and how each ended, ticks counted in later
    adoption cycles and in start cycles, the copies not adopted on T."""
    import random
    rng = random.Random("rx-model-self-check-defer")
    cover = Counter()
    fields = ("data", "parity_err", "framing_err", "brk", "ts", "edge_cycle", "gap",
              "place_cycle", "data_done_cycle", "stop_tick_cycle", "strobe_cycle",
              "done_cycle", "line_done_cycle")

    def values(frame):
        return tuple(getattr(frame, name) for name in fields)

    ts_of = lambda c: 5 + 3 * c  # noqa: E731  distinct value per cycle
    for rate in DEFER_RATES:
        for number in range(DEFER_STREAMS):
            stream = _defer_stream(rng, rate)
            ticks = stream.ticks
            pend, transitions, end = stream.stimulus()
            label = f"deferred start {rate} stream {number}"
            model, _, frames = _model_run(label + " plain", pend, transitions, end, ts_of)
            assert len(model.false_starts) == DEFER_ITEMS // 3 and not model.defers, (
                label, "plain run", model.false_starts, model.defers)
            cfg = pend[0][1]
            copies, plan = [], []
            for index, (place, lead) in enumerate(model.starts):
                kind = DEFER_KINDS[(index + number * 3) % len(DEFER_KINDS)]
                requal = ticks[_sample_tick_index(ticks, place, lead, 0)]
                count = {"hold_1": 1, "hold_2": 2, "hold_3": 3,
                         "to_before_requal": max(requal - 1 - place, 1),
                         "to_requal": requal - place, "over_requal": requal - place}.get(kind)
                if kind == "tick_in_start":
                    count = next(t for t in ticks if t > place + 1) - place
                cycles = list(range(place, place + count))
                if kind == "over_requal":
                    cycles.append(requal)
                copies += _defer_copies(copies[-1][1] if copies else cfg, cycles)
                plan.append((place, kind, count, requal))
            pend_held = pend + copies
            held = RxModel(8, 32)
            for item in pend_held:
                held.set_cfg(*item)
            trace, held_frames = _compare(label, held, pend_held, transitions, end, 8, ts_of)
            _receiver_alone_check(label, held, pend_held, trace, end, ts_of)
            assert held.starts == _lead_oracle(trace) == model.starts, (label, held.starts)
            wrong = []
            if [values(f) for f in held_frames] != [values(f) for f in frames]:
                wrong.append(f"frames {[values(f) for f in held_frames]} against "
                             f"{[values(f) for f in frames]}")
            if held.false_starts != model.false_starts:
                wrong.append(f"false starts {held.false_starts} against {model.false_starts}")
            by_place = {f.place_cycle: f for f in held_frames}
            defer_of = {item["place"]: item for item in held.defers}
            adopted = set(held.adopt_cycles)
            for place, kind, count, requal in plan:
                start = min(place + count, requal)
                how = "DATA" if start == requal else "START"
                frame = by_place.get(place)
                if frame is None and how == "DATA":
                    how = "false_start"
                item = defer_of.get(place)
                got = None if item is None else (item["end"], item["how"])
                want = (start, how)
                if got != want or (frame is not None and frame.start_cycle != start) \
                        or not set(range(place, start)) <= adopted \
                        or (kind == "over_requal" and (requal in adopted
                                                       or requal not in held.firm_cycles)):
                    wrong.append(f"{kind} from W {place} (T {requal}): deferred start ended "
                                 f"{got}, want {want}; started in "
                                 f"{None if frame is None else frame.start_cycle}; adoptions "
                                 f"{sorted(c for c in adopted if place <= c <= requal + 1)}")
                    continue
                cover[f"{kind}_{how}"] += 1
                cover["held_ticks"] += item["held_ticks"]
                cover["start_tick"] += item["start_tick"]
                cover["not_adopted_on_requal"] += kind == "over_requal"
            cover["late_settled_in_hunt"] += sum(
                1 for cycle, what, *_ in held.late_fixes
                if what == "start" and cycle - 1 in set(held.firm_cycles))
            if wrong:
                _finding("deferred start", f"{label}: " + "; ".join(wrong))
        # one frame deferred over an arm, one over a disabled cycle
        place = next(f.place_cycle for f in frames if f.place_cycle > 0)
        plain_arm = RxModel(8, 32)
        for item in pend:
            plain_arm.set_cfg(*item)
        plain_frames = plain_arm.run(transitions, end, ts_of, arm_cycles=[place + 1])
        for what, extra, arms in (
                ("arm", _defer_copies(cfg, range(place, place + 3)), [place + 1]),
                ("disabled", _defer_copies(cfg, [place]) + [
                    (place + 1, _disabled_copy(cfg)), (place + 3, copy.deepcopy(cfg))], [])):
            case = f"deferred start {rate} over an {what}" if what == "arm" else \
                f"deferred start {rate} dropped by enable 0"
            held = RxModel(8, 32)
            for item in pend + extra:
                held.set_cfg(*item)
            held_frames = _compare(case, held, pend + extra, transitions, end, 8, ts_of,
                                   arm_cycles=arms)[1]
            item = [entry for entry in held.defers if entry["place"] == place]
            if what == "arm":
                ok = [values(f) for f in held_frames] == [values(f) for f in plain_frames] \
                    and [values(f) for f in held.dropped] \
                    == [values(f) for f in plain_arm.dropped] \
                    and any(f.place_cycle == place for f in held.dropped) and item
            else:
                lost = next(f for f in frames if f.place_cycle == place)
                ok = [item_["how"] for item_ in item] == ["disabled"] \
                    and [values(f) for f in held_frames if f.done_cycle < place] \
                    == [values(f) for f in frames if f.done_cycle < place] \
                    and not any(f.edge_cycle == lost.edge_cycle for f in held_frames)
            if ok:
                cover[f"{what}_dropped"] += 1
            else:
                _finding("deferred start", f"{case}: from W {place}: deferred {item}; frames "
                         f"{[values(f) for f in held_frames]}, dropped "
                         f"{[values(f) for f in held.dropped]}")
    wanted = [f"{kind}_{how}" for kind, how in (
        ("hold_1", "START"), ("hold_3", "START"), ("to_before_requal", "START"),
        ("to_requal", "DATA"), ("to_requal", "false_start"), ("over_requal", "DATA"),
        ("over_requal", "false_start"), ("tick_in_start", "START"))]
    wanted += ["held_ticks", "start_tick", "not_adopted_on_requal", "arm_dropped",
               "disabled_dropped"]
    missing = [name for name in wanted if not cover[name]]
    if not _FINDINGS:
        assert not missing, f"deferred-start cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


def _disabled_copy(cfg):
    """``cfg`` with enable 0."""
    off = copy.deepcopy(cfg)
    off.enable = 0
    return off


# Idle-line pulse pairs (spec 4.3 "Long start", 4.6): two low pulses under two
# ticks with a high run of exactly three tick samples between them and no
# start edge after them: neither is long, so neither arms a long start, and
# the filter passes neither. Rates, pairs per rate.
IDLE_PULSE_PAIR_RATES = ("p2.1", "p2.55", "p3.3", "p8.02", "p9.44")
IDLE_PULSE_PAIRS = 24


def _low_pulse(rng, ticks, index, longest, begin_low, begin_high):
    """A low pulse under two ticks (first cycle, last cycle) beginning in
    begin_low..begin_high and covering ticks[index] (at most ``longest``
    clock samples; three tick samples only from the first's clock to the
    third's), or None."""
    begin = rng.randint(begin_low, begin_high)
    length = rng.randint(1, longest)
    last = begin + length - 1
    covered = [tick for tick in ticks[index:index + 4] if begin <= tick <= last]
    if last < ticks[index] or len(covered) > 3 \
            or (len(covered) == 3 and (covered[0] != begin or covered[2] != last)):
        return None
    return begin, last, len(covered)


def _idle_pulse_pair_check():
    """IDLE_PULSE_PAIR_RATES: on an idle 8N1 line (ACC_W 32), pairs of low
    pulses under two ticks, each covering one to three tick samples, the
    high run between them exactly three tick samples, idle for three bit
    times or more after each pair. Both implementations agree (the channel
    against its parts alone too); the low-run measure is never 1, nothing
    arms a long start and nothing starts (no frame, no false start); else a
    finding with the pulses' cycles. Returns the counts of the pairs by the
    tick samples the two pulses cover."""
    import random
    from model.ot_types import ChCfg
    rng = random.Random("rx-model-self-check-idle-pulse-pair")
    cover = Counter()
    for rate in IDLE_PULSE_PAIR_RATES:
        inc = _rate_inc(rate)
        period = (1 << 32) / inc
        longest = -(-(2 << 32) // inc)
        adopt = 5
        horizon = int((IDLE_PULSE_PAIRS + 2) * 6 * 8 * period) + 400
        ticks = tick_cycles([(adopt + 1, inc)], horizon, 32)
        levels, pairs = [], []
        index = bisect_right(ticks, adopt + 8 + round(24 * period))
        while len(pairs) < IDLE_PULSE_PAIRS:
            index += rng.randint(24, 40)
            for _ in range(1000):
                first = _low_pulse(rng, ticks, index, longest, ticks[index - 1] + 1,
                                   ticks[index])
                if first is None:
                    continue
                high = bisect_right(ticks, first[1])        # the first high tick sample
                second = _low_pulse(rng, ticks, high + 3, longest, ticks[high + 2] + 1,
                                    ticks[high + 3])
                if second is not None:
                    break
            assert second is not None, (rate, "no pulse pair at tick", index)
            levels += [(first[0], 0), (first[1] + 1, 1), (second[0], 0), (second[1] + 1, 1)]
            pairs.append((first, second))
            cover[f"covered_{first[2]}_{second[2]}"] += 1
            index = bisect_right(ticks, second[1])
        end = ticks[index] + round(40 * period)
        cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
        pend = [(adopt, cfg)]
        transitions = [(c - 1, level) for c, level in normalize(levels)]
        label = f"idle pulse pairs {rate}"
        ts_of = lambda c: 13 + 3 * c  # noqa: E731  distinct value per cycle
        model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
        _receiver_alone_check(label, model, pend, trace, end, ts_of)
        cover["pairs"] += len(pairs)
        if frames or model.starts or model.false_starts or model.long_arms or any(trace["long"]):
            _finding("idle pulse pairs", f"{label}: something started or was long; channel "
                     f"adopts baud_inc {inc} (ACC_W 32, 8N1) in cycle {adopt}; low pulses "
                     f"(first, last cycle of sync, tick samples covered) {pairs}; starts "
                     f"{model.starts}, false starts {model.false_starts}, long arms "
                     f"{model.long_arms}, long in cycles "
                     f"{[c for c, level in enumerate(trace['long']) if level][:20]}")
    return dict(cover)


# The low-run measure (spec 4.6) against its definition: tick periods, the
# two of them whole numbers, at each accumulator width; runs of every length
# up to ceil(2P) + LOW_RUN_LONGER clock samples from every clock of a tick
# period, LOW_RUN_REPEATS times each (the phase walks on between them).
LOW_RUN_PERIODS = (1.7, 2.0, 2.1, 2.55, 3.0, 3.3, 8.02, 9.44, 54.254)
LOW_RUN_ACC_WS = (16, 24, 32)
LOW_RUN_LONGER = 4
LOW_RUN_REPEATS = 2


def _low_run_check():
    """ot_low_run (spec 4.6) on runs of sync from a tick generator
    (tick_gen_trace, its ticks tick_cycles'): low_run_cycles gives long 1
    in exactly the cycles of a low run in which (n - n0) * baud_inc >=
    2^(ACC_W+1) (n0 the run's first cycle), at every period of
    LOW_RUN_PERIODS and width of LOW_RUN_ACC_WS; so a run of 1..ceil(2P)
    clock samples (any pulse under two ticks, section 4.2) is never long
    and one of 2P + 1 or more is long in its last cycle. Returns the counts:
    runs by that class, and the cycles where long first holds by K (the
    phase compare at two ticks, or three ticks)."""
    cover = Counter()
    for acc_w in LOW_RUN_ACC_WS:
        for period in LOW_RUN_PERIODS:
            inc = round((1 << acc_w) / period)
            two = 2 << acc_w                       # two tick periods, in increments
            longest = -(-two // inc)               # ceil(2P) clock samples
            gap = -(-(1 << acc_w) // inc)          # ceil(P): clocks per tick, at most
            lengths = range(1, longest + LOW_RUN_LONGER + 1)
            runs = len(lengths) * gap * LOW_RUN_REPEATS
            end = runs * (longest + LOW_RUN_LONGER + 2 * gap + 2) + 100
            ticks, phase = tick_gen_trace([(-1, inc)], end, acc_w)
            assert ticks == tick_cycles([(-1, inc)], end, acc_w), (acc_w, period)
            sync = [1] * end
            starts = []
            cursor = 3
            for length in lengths:
                for offset in range(gap):
                    for _ in range(LOW_RUN_REPEATS):
                        first = ticks[bisect_right(ticks, cursor)] + offset
                        sync[first:first + length] = [0] * length
                        starts.append((first, length))
                        cursor = first + length + 1
            assert cursor < end, (acc_w, period, cursor, end)
            got = set(low_run_cycles(sync, ticks, phase))
            want = {first + k for first, length in starts for k in range(length)
                    if k * inc >= two}
            label = f"low-run measure, ACC_W {acc_w}, {period} clocks a tick"
            assert got == want, (label, "long differs from (n - n0) * baud_inc >= "
                                 "2^(ACC_W+1)", sorted(got ^ want)[:10])
            tick_set = set(ticks)
            for first, length in starts:
                is_long = first + length - 1 in got
                if length <= longest:
                    assert not is_long, (label, "a pulse under two ticks is long", first, length)
                    cover["short_never_long"] += 1
                elif length * inc >= two + inc:        # 2P + 1 clock samples or more
                    assert is_long, (label, "a run of 2P + 1 samples is not long", first, length)
                    cover["long_at_2p_plus_1"] += 1
                if is_long:
                    onset = min(first + k for k in range(length) if first + k in got)
                    k_ticks = sum(1 for c in range(first + 1, onset + 1) if c in tick_set)
                    cover[f"onset_k{min(k_ticks, 3)}"] += 1
            cover["periods"] += 1
    assert cover["onset_k2"] and cover["onset_k3"], dict(cover)
    return dict(cover)


# Random streams of one pulse per frame (spec 4.3's margins): rates (with
# weights) and formats; frames per stream.
ONE_PULSE_RATES = (("p3.3", 3), ("p4.29", 3), ("p8.02", 3), ("p9.44", 3), ("p54.254", 1))
ONE_PULSE_STREAMS = 300
ONE_PULSE_FRAMES = (4, 9)


def _one_pulse_trial(rng):
    """A stream of 8x frames at the nominal rate, random format (5..9 data
    bits, parity none, even or odd, one or two stop bits), mostly back to
    back, else behind one to three idle bits, each with one pulse under two
    ticks (1..ceil(2P) clock samples; three tick samples only from the
    first's clock to the third's) of the other level anywhere in one of its
    bits (a clock of the bit's level on each side) or, behind an idle gap,
    a low pulse on the idle line before it. Returns (pending copies, rx_i
    transitions, end cycle, ticks, plan: per frame its start edge, data and
    the fields expected, the pulse (position or "idle", level, first cycle,
    clock samples, tick samples covered) and whether its start bit is the
    seven-sample start bit (_seven_sample_start))."""
    from model.ot_types import ChCfg
    names, weights = zip(*ONE_PULSE_RATES)
    rate = rng.choices(names, weights)[0]
    inc = MEND_RATES.get(rate) or STOP_PULSE_RATES[rate]
    cfg = ChCfg(enable=1, baud_inc=inc, data_bits=rng.randint(5, 9), parity=rng.randint(0, 2),
                two_stop=rng.randint(0, 1), trig_framing_en=1, trig_break_en=1)
    adopt = rng.randint(0, 5)
    period = (1 << 32) / inc
    bit = 8 * period
    longest = -(-2 * (1 << 32) // inc)
    count = rng.randint(*ONE_PULSE_FRAMES)
    nbits = 1 + cfg.data_bits + (cfg.parity != PAR_NONE) + 1 + cfg.two_stop
    ticks = tick_cycles([(adopt + 1, inc)], int((count + 1) * (nbits + 4) * bit) + 200, 32)
    levels, plan = [], []
    start_edge = adopt + 8 + round(3 * bit) + rng.randint(0, int(period))
    phase = rng.random()
    gap_before = True
    for _ in range(count):
        data = rng.getrandbits(cfg.data_bits)
        bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
        if cfg.parity != PAR_NONE:
            bits.append((bin(data).count("1") + (cfg.parity == PAR_ODD)) % 2)
        bits += [1] * (1 + cfg.two_stop)
        edges = [start_edge + round(k * bit + phase) - round(phase) for k in range(nbits + 1)]
        pulse = None
        for _ in range(100):
            idle = gap_before and rng.random() < 0.2
            if idle:
                # on the idle line, ending up to four ticks before the edge
                level, low, high = 0, start_edge - round(4 * period) - longest, start_edge - 2
                position = "idle"
            else:
                position = rng.randrange(nbits)
                level = 1 - bits[position]
                low, high = edges[position] + 1, edges[position + 1] - 2
            length = rng.randint(1, longest)
            begin = rng.randint(low, high)
            if begin + length > high + 1:
                continue
            index = bisect_right(ticks, begin - 1)
            covered = [t for t in ticks[index:index + 4] if t < begin + length]
            if len(covered) < 3 or (len(covered) == 3 and covered[0] == begin
                                    and covered[2] == begin + length - 1):
                pulse = (position, level, begin, length, len(covered))
                break
        levels += list(zip(edges, bits))
        if pulse is not None:
            levels += [(pulse[2], pulse[1]), (pulse[2] + pulse[3], 1 - pulse[1])]
        plan.append(dict(start_edge=start_edge, data=data, bits=bits, pulse=pulse,
                         want=(data, 0, 0, 0), seven_sample=pulse is not None
                         and pulse[0] == 0 and _seven_sample_start(
                             ticks, start_edge, edges[1], pulse[2:4])))
        gap_before = rng.random() < 0.35
        start_edge = edges[-1] + (round(rng.randint(1, 3) * bit) + rng.randint(0, 3)
                                  if gap_before else 0)
    end = start_edge + round(3 * bit)
    levels = normalize(levels)
    return rate, [(adopt, cfg)], [(c - 1, level) for c, level in levels], end, ticks, plan


def _one_pulse_check(count=ONE_PULSE_STREAMS):
    """Random streams of one pulse per frame (_one_pulse_trial): both
    implementations agree (_compare, the channel against its parts alone,
    every lead the placement table's), and every frame is as sent: one
    record, its data, no flag, no false start, its timestamp the last load
    of the edge register at or before its start edge (_start_edges with the
    run's set cycles: a low pulse on the idle line just before the edge
    gives its own). Frames not as sent, and frames behind a low pulse on
    the idle line placed outside IDLE_PULSE_OFFSETS from their first tick,
    are findings with their trace, whose start bit may be the seven-sample
    start bit (spec 4.3, "Long start") too.
    Returns the counts: frames by rate and by the pulse's place, the
    placements from the edge's first tick by the pulse's place, and the
    frames not as sent."""
    import random
    rng = random.Random("rx-model-self-check-one-pulse")
    cover = Counter()
    for trial in range(count):
        rate, pend, transitions, end, ticks, plan = _one_pulse_trial(rng)
        label = f"one pulse {trial} ({rate})"
        ts_of = lambda c: 3 + 7 * c  # noqa: E731  distinct value per cycle
        model, trace, frames = _model_run(label, pend, transitions, end, ts_of)
        _receiver_alone_check(label, model, pend, trace, end, ts_of)
        assert model.starts == _lead_oracle(trace), (label, model.starts)
        placements = _start_placements(trace)
        loads = _start_edges([(c + 1, level) for c, level in transitions], ticks,
                             model.set_cycles)
        cfg = pend[0][1]
        stop1 = 1 + cfg.data_bits + (cfg.parity != PAR_NONE)
        received = _frames_by_plan(plan, frames, model)
        cover[f"frames_{rate}"] += len(plan)
        for index, (item, (got, false_starts)) in enumerate(zip(plan, received)):
            pulse = item["pulse"]
            where = "none" if pulse is None else "idle" if pulse[0] == "idle" else \
                "start" if pulse[0] == 0 else "stop" if pulse[0] >= stop1 else \
                "parity" if pulse[0] == stop1 - 1 and cfg.parity != PAR_NONE else "data"
            cover[f"pulse_{where}"] += 1
            edge = max(c for c in loads if c <= item["start_edge"])
            fields = [(f.data, f.parity_err, f.framing_err, f.brk, f.edge_cycle) for f in got]
            if fields == [(*item["want"], edge)] and not false_starts:
                place = placements[got[0].place_cycle]
                offset = place["placed"] - bisect_right(ticks, item["start_edge"] - 1)
                cover[f"{where}_placed_{offset}".replace("-", "minus")] += 1
                cover["long_starts"] += place["long"]
                _SEVEN_SAMPLE["one pulse per frame"] += item["seven_sample"]
                if where != "idle" or offset in IDLE_PULSE_OFFSETS:
                    continue
                what = f"placed {offset:+d} ticks from its first tick, outside " \
                    f"{IDLE_PULSE_OFFSETS}"
            else:
                what = "not as sent"
                cover[f"not_as_sent_{where}"] += 1
                cover["not_as_sent"] += 1
                cover["not_as_sent_seven_sample"] += item["seven_sample"]
            texts = []
            for back in (index - 1, index):
                if back < 0:
                    continue
                sent = plan[back]
                texts.append(_frame_trace(
                    trace, placements, sent["start_edge"],
                    f"bits {sent['bits']} (data {sent['data']:#04x}), pulse (bit position or "
                    f"idle, level, first cycle, clock samples, tick samples covered) "
                    f"{sent['pulse']}", frames,
                    plan[back + 1]["start_edge"] if back + 1 < len(plan) else NEVER))
            _not_as_sent("one pulse per frame", f"{label}: frame {index} {what} (pulse "
                         f"{where}); channel adopts baud_inc {cfg.baud_inc} (ACC_W 32, "
                         f"{cfg.data_bits} data bits, parity {cfg.parity}, two_stop "
                         f"{cfg.two_stop}) in cycle {pend[0][0]}; cycles of sync (rx_i one "
                         f"cycle earlier)\n  " + "\n  ".join(texts),
                         item["seven_sample"] and what == "not as sent")
    wanted = [f"frames_{rate}" for rate, _ in ONE_PULSE_RATES] + [
        f"pulse_{where}" for where in ("idle", "start", "data", "parity", "stop")]
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"one-pulse cases not exercised: {missing} ({dict(cover)})"
    return dict(cover)


# The reported cases of one 8x channel, ACC_W 32, 8N1, in the cycles the
# records count (the timestamp of the cycle; rx_i low in cycle c gives a
# record stamped c): (name, baud_inc, rx_i levels from the cycle named,
# end cycle, records (data, timestamp) sent). The channel adopts its
# settings in cycle -3, so that its increment counts from cycle -2.
def _reported_frame(first, bit, data):
    """rx_i levels of an 8N1 frame sent from cycle ``first``, bits of ``bit``
    clocks rounded to the clock."""
    bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
    return [(first + round(k * bit), level) for k, level in enumerate(bits)]


REPORTED_CASES = (
    ("0x5A, a low pulse in its stop bit, 0xA5 behind it; 8.020 clocks a tick", 535_532_082,
     _reported_frame(5, 8 * (1 << 32) / 535_532_082, 0x11) + [
         (968, 0), (1096, 1), (1160, 0), (1224, 1), (1353, 0), (1417, 1), (1481, 0),
         (1545, 1), (1568, 0), (1585, 1), (1609, 0), (1673, 1), (1738, 0), (1802, 1),
         (1866, 0), (1994, 1), (2058, 0), (2123, 1)],
     2800, ((0x11, 5), (0x5A, 968), (0xA5, 1609))),
    ("0x5A, a low pulse in its stop bit, 0xA5 behind it; 9.44 clocks a tick", 454_975_349,
     _reported_frame(5, 8 * (1 << 32) / 454_975_349, 0x11)
     + _reported_frame(941, 8 * (1 << 32) / 454_975_349, 0x5A) + [(1649, 0), (1668, 1)]
     + _reported_frame(1696, 8 * (1 << 32) / 454_975_349, 0xA5),
     3000, ((0x11, 5), (0x5A, 941), (0xA5, 1696))),
    ("0x8D, a high pulse over its edge's first three tick samples; 3.300 clocks a tick",
     1_301_505_241,
     [(83, 0), (86, 1), (93, 0), (109, 1), (136, 0), (162, 1), (215, 0), (294, 1)],
     600, ((0x8D, 83),)),
    ("0x75, a high pulse 2.96 tick periods after its edge; 9.44 clocks a tick", 454_975_349,
     [(309, 0), (336, 1), (355, 0), (384, 1), (460, 0), (535, 1), (611, 0), (686, 1),
      (913, 0), (988, 1)],
     1400, ((0x75, 309),)),
    # Spec 4.3, "Long start": seven-sample start bits, each 0x8D (data bit 0
    # high) with a high pulse from the clock of its start bit's third tick
    # sample to that of its fifth; the filter never passes the start bit.
    ("0x8D, a high pulse on the third to fifth of its start bit's seven tick samples; 8.020 "
     "clocks a tick", 535_532_082,
     _reported_frame(342, 8 * (1 << 32) / 535_532_082, 0x8D) + [(365, 1), (382, 0)],
     1240, ((0x8D, 342),)),
    ("0x8D, a high pulse on the third to fifth of its start bit's seven tick samples; 9.44 "
     "clocks a tick, a start bit of 75 clocks", 454_975_349,
     [(35, 0), (63, 1), (82, 0), (110, 1), (186, 0), (261, 1), (412, 0), (639, 1)],
     1092, ((0x8D, 35),)),
    ("0x8D, a high pulse on the third to fifth of its start bit's seven tick samples; 2.1 "
     "clocks a tick, the low run before the pulse under two tick periods",
     round((1 << 32) / 2.1),
     [(109, 0), (114, 1), (119, 0), (125, 1), (142, 0), (159, 1), (193, 0), (243, 1)],
     344, ((0x8D, 109),)),
    # Spec 4.3, "Which edge Y is": 0xA5 with a low pulse under two ticks in
    # its stop bit (whose edge the edge register takes, spec 4.4), 0x8D
    # behind it with a high pulse in its start bit that keeps the filter
    # from passing it (data bit 0 high): a long start placed for the start
    # bit's own edge (lbase = next_age), each stamped as the lock gives.
    # Right behind: the run from the start bit's pulse end is the long one,
    # lbase 7, to DATA.
    ("0xA5 with a one-clock low pulse at the end of its stop bit, 0x8D right behind with a "
     "high pulse in its start bit; 2.09 clocks a tick", 2_055_008_276,
     [(49, 0), (66, 1), (83, 0), (100, 1), (116, 0), (150, 1), (167, 0), (183, 1), (215, 0),
      (216, 1), (217, 0), (222, 1), (227, 0), (233, 1), (250, 0), (267, 1), (300, 0),
      (350, 1)],
     520, ((0xA5, 49), (0x8D, 215))),
    # Three clocks of idle line after the pulse: the stop pulse's edge five
    # ticks before the start bit's, lbase 2 with age 7, the start edge in
    # reserve; the re-qualification on the next edge passes.
    ("0xA5 with a low pulse in its stop bit, three clocks of idle line, 0x8D with a high "
     "pulse in its start bit; 2.6 clocks a tick", 1_651_910_498,
     [(41, 0), (61, 1), (82, 0), (103, 1), (124, 0), (165, 1), (186, 0), (207, 1), (241, 0),
      (247, 1), (252, 0), (259, 1), (265, 0), (272, 1), (293, 0), (314, 1), (356, 0),
      (418, 1)],
     640, ((0xA5, 41), (0x8D, 241))),
    # Four clocks of idle line after a one-clock stop pulse: lbase 2, to
    # START.
    ("0xA5 with a one-clock low pulse in its stop bit, four clocks of idle line, 0x8D with a "
     "high pulse in its start bit; 2.09 clocks a tick", 2_055_008_276,
     [(30, 0), (47, 1), (64, 0), (80, 1), (97, 0), (131, 1), (147, 0), (164, 1), (196, 0),
      (197, 1), (202, 0), (208, 1), (213, 0), (218, 1), (235, 0), (252, 1), (285, 0),
      (335, 1)],
     500, ((0xA5, 30), (0x8D, 196))),
)
# Model cycle of the reported cases' cycle 0, so that the adoption comes
# after reset.
REPORTED_OFFSET = 10


def _reported_check():
    """The reported cases (REPORTED_CASES) fed at the channel level: the
    ticks from the phase accumulator at their increment, the tick samples
    the cases name (rx_i two cycles before the tick), sync rx_i two cycles
    later. Both implementations agree, and the records are the frames sent,
    no flags, each stamped with the start edge the edge register takes (its
    cycle less TsSyncLatency, spec 4.4: the frame's own, or the edge of a
    low pulse in the stop bit before it that the lock keeps): the
    seven-sample start bits too, through the long start of spec 4.3.
    Returns per case the records [(data, timestamp, parity_err,
    framing_err, brk)], the starts [(cycle, lead)], the long starts
    [(cycle, base, state entered)], the long starts with the start edge in
    reserve [(cycle, re-qualification tick, how)], the false starts and the
    set cycles, in the cases' cycles."""
    from model.ot_types import ChCfg
    out = {}
    for name, inc, levels, end, sent in REPORTED_CASES:
        cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
        pend = [(REPORTED_OFFSET - 3, cfg)]
        model = RxModel(8, 32)
        for item in pend:
            model.set_cfg(*item)
        # rx_i in cycle c is held by the first synchronizer flop from c + 1
        transitions = [(c + 1 + REPORTED_OFFSET, level) for c, level in sorted(levels)]
        _, frames = _compare(name, model, pend, transitions, end + REPORTED_OFFSET, 8,
                             lambda c: c - REPORTED_OFFSET)
        got = [(f.data, f.ts - TS_SYNC_LATENCY, f.parity_err, f.framing_err, f.brk)
               for f in frames]
        assert got == [(data, ts, 0, 0, 0) for data, ts in sent], (name, got)
        out[name] = dict(records=got,
                         starts=[(c - REPORTED_OFFSET, lead) for c, lead in model.starts],
                         sets=[c - REPORTED_OFFSET for c in model.set_cycles],
                         long_starts=[(c - REPORTED_OFFSET, base, STATE_NAMES[state])
                                      for c, base, state in model.long_starts],
                         long_alts=[(c - REPORTED_OFFSET, tick - REPORTED_OFFSET, how)
                                    for c, tick, how in model.long_alts],
                         false_starts=[c - REPORTED_OFFSET for c in model.false_starts])
    return out


# Spec 4.3, "Long start" and "Which edge Y is", on REPORTED_CASES (by the
# start of their names): the long start each takes for its 0x8D, as (lbase,
# state entered, the outcome of a start edge kept in reserve: None where it
# keeps none). Behind a stop pulse with the long run from the start bit's
# pulse end, lbase 7 to DATA; behind one three clocks before the start
# bit's edge, five ticks after the pulse's, lbase 2 with age 7, the start
# edge in reserve, and the re-qualification on the next edge passes ("B");
# behind one four clocks before it, lbase 2; a seven-sample start bit
# behind a clean stop bit whose low run before the pulse is not long, the
# start edge in reserve, turned to it ("A").
LONG_ALT_CASES = (
    ("0xA5 with a one-clock low pulse at the end of its stop bit", (7, DATA, None)),
    ("0xA5 with a low pulse in its stop bit, three clocks of idle line", (2, START, "B")),
    ("0xA5 with a one-clock low pulse in its stop bit, four clocks", (2, START, None)),
    ("0x8D, a high pulse on the third to fifth of its start bit's seven tick samples; 2.1 ",
     (2, START, "A")),
)


def _long_alt_check():
    """LONG_ALT_CASES at the channel level, as _reported_check feeds them
    (ACC_W 32, 8N1): both implementations agree, the channel against its
    parts alone too, every lead the placement table's, the records as sent
    (REPORTED_CASES), and the 0x8D frame taken by the long start named,
    placed for its own start edge (the start edge kept in reserve and
    turned to it for "A", spec 4.3); then each rerun over adoptions from
    that long start's cycle (_long_over_adoptions): deferred, passing on
    the next edge or turning to the start edge in START and in the
    deferral alike, or, to DATA, no idle point. Returns the counts;
    anything not so is a finding."""
    from model.ot_types import ChCfg
    cover = Counter()
    for prefix, (lbase, entered, how) in LONG_ALT_CASES:
        (name, inc, levels, end, sent), = [case for case in REPORTED_CASES
                                           if case[0].startswith(prefix)]
        cfg = ChCfg(enable=1, baud_inc=inc, data_bits=8, trig_framing_en=1, trig_break_en=1)
        pend = [(REPORTED_OFFSET - 3, cfg)]
        transitions = [(c + 1 + REPORTED_OFFSET, level) for c, level in sorted(levels)]
        end += REPORTED_OFFSET
        ts_of = lambda c: c - REPORTED_OFFSET  # noqa: E731  the cases' cycles
        model, trace, frames = _model_run(name, pend, transitions, end, ts_of)
        _receiver_alone_check(name, model, pend, trace, end, ts_of)
        assert model.starts == _lead_oracle(trace), (name, model.starts)
        placements = _start_placements(trace)
        ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
        records = [(f.data, f.ts - TS_SYNC_LATENCY, f.parity_err, f.framing_err, f.brk)
                   for f in frames]
        last = frames[-1] if frames else None
        long_of = {cycle: (base, state) for cycle, base, state in model.long_starts}
        alt_of = {cycle: outcome for cycle, _, outcome in model.long_alts}
        ok = records == [(data, ts, 0, 0, 0) for data, ts in sent] and not model.false_starts \
            and last is not None and long_of.get(last.place_cycle) == (lbase, entered) \
            and alt_of.get(last.place_cycle) == how
        if ok:
            place = placements[last.place_cycle]
            ok = place["alt"] == how and place["placed"] == (place["A"] if how == "A"
                                                             else place["B"])
        if not ok:
            _finding("start edge in reserve", f"{name}: records {records}, sent {sent}; long "
                     f"starts {model.long_starts}, start edge in reserve {model.long_alts}, "
                     f"want lbase {lbase} to {STATE_NAMES[entered]} with {how}; false starts "
                     f"{model.false_starts}")
            continue
        cover[f"long_base_{lbase}_{STATE_NAMES[entered]}_alt_{how}"] += 1
        _long_over_adoptions(f"{name}, over adoptions", pend, transitions, end, ticks,
                             last.place_cycle, cover)
    return dict(cover)


def _self_check(count=300, resync_count=200, start_edge_count=60, defer=False):
    """Event model against the per-clock simulation on random short streams,
    then on streams aimed at LINE_WAIT (framing errors with long low stop
    bits), then on streams aimed at the start-edge lock (high runs of three
    tick samples after a false start), then on streams with falling edges
    while the channel is disabled and a start edge soon after the enable,
    then on streams with pulses on the stop samples, then on streams with
    one pulse per frame and the next frame right behind, then on streams
    with a low pulse at the end of a stop bit that the edge lock keeps and
    the next frame right behind, with high pulses early in a start bit and
    with low pulses on an idle line just before a start edge
    (_next_edge_check), then the sweeps of the 8x stop set
    (_stop_set_check) and of high pulses early in a start bit
    (_start_pulse_check), then the reported cases (_reported_check), then
    back-to-back frames with a high pulse early in each start bit and the
    examples of the stop reference tick (_stop_ref_check), then the
    seven-sample start bit's example (_seven_sample_example_check), the
    start-bit sweep at 8.02 clocks a tick (_start_bit_sweep_check), low
    pulses on the idle line before three high tick samples
    (_idle_three_high_check), seven-sample start bits at 2.05 to 9.44
    clocks a tick with the long start deferred by an adoption too
    (_seven_sample_check), pairs of low pulses on the idle line
    (_idle_pulse_pair_check), the low-run measure against its definition
    (_low_run_check), random streams with one pulse per frame
    (_one_pulse_check), starts deferred by adoptions (_defer_check) and
    the long starts of the reported cases, with the start edge in reserve
    or not, over adoptions (_long_alt_check); the long starts with the
    start edge in reserve that all comparisons met (_compare.alt_cover,
    in ``_self_check.long_alt_paths``) must include ones passed on the next
    edge and ones turned to the start edge, each in START and in a
    deferral, and one dropped with its deferral;
    with ``defer`` the frames not as sent or outside a
    margin that the checks find (_stop_ref_check's and the findings,
    _finding), a seven-sample start bit's among them, are left in
    ``_self_check.not_as_sent`` for the caller to fail on; the frames with
    a seven-sample start bit decoded as sent are counted by check in
    ``_self_check.seven_sample``; every 8x comparison also checks that
    frames behind
    a frame with shift 0 behave as with S the last stop sample tick, and
    frames behind one whose Y is its Z as with S from the base edge
    (_shift_zero_check). The second set must exercise every
    LINE_WAIT path, the third every release case of the lock, the fourth
    every disabled kind."""
    import random
    from collections import Counter
    from model.ot_types import ChCfg, baud_inc_for
    rng = random.Random("rx-model-self-check")
    _DEFER[0] = defer
    del _FINDINGS[:]
    _SEVEN_SAMPLE.clear()
    _compare.alt_cover.clear()
    adopt_cover = Counter()
    for trial in range(count):
        oversample, pend, transitions, end = _random_trial(rng)
        # ACC_W 16, 24 or 32: the increments keep their rate (scaled), the
        # bits above 24 (the marks of the copies above) stay where they are.
        acc_w = rng.choice([16, 24, 24, 32])
        for _, item in pend:
            low, high = item.baud_inc & 0xFFFFFF, item.baud_inc & ~0xFFFFFF
            item.baud_inc = high | (low << (acc_w - 24) if acc_w >= 24 else low >> (24 - acc_w))
        model = RxModel(oversample, acc_w)
        for item in pend:
            model.set_cfg(*item)
        ts_of = lambda c: 1000 + 3 * c  # noqa: E731  distinct value per cycle
        phase_c, phase_f = rng.randint(1, 200), rng.randint(1, 200)
        capture = (lambda c: (c // phase_c) % 3 != 0) if rng.random() < 0.7 else None
        fire = (lambda c: (c // phase_f) % 2 == 0) if rng.random() < 0.7 else None
        trace, _ = _compare(trial, model, pend, transitions, end, oversample, ts_of,
                            capture=capture, fire=fire)
        states = trace["states"]
        for cycle, changed in zip(model.adopt_cycles, model.adopt_changed):
            where = STATE_NAMES[states[cycle]]
            adopt_cover[f"{'changed' if changed else 'unchanged'}_in_{where}"] += 1
        adopt_cover["disabled_low_to_line_wait"] += sum(
            1 for c in range(1, len(states)) if states[c] == LINE_WAIT and states[c - 1] == HUNT)
    wanted = ("changed_in_HUNT", "changed_in_LINE_WAIT", "changed_in_BREAK_WAIT",
              "unchanged_in_HUNT", "unchanged_in_DATA", "disabled_low_to_line_wait")
    missing = [name for name in wanted if not adopt_cover[name]]
    assert not missing, f"adoption paths not exercised: {missing} ({dict(adopt_cover)})"
    _self_check.adopt_cover = dict(adopt_cover)
    resync_rng = random.Random("rx-model-self-check-line-wait")
    cover = Counter()
    for trial in range(resync_count):
        oversample, pend, transitions, end, tick = _resync_trial(resync_rng)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        trace, frames = _compare(f"line-wait {trial}", model, pend, transitions, end,
                                 oversample, lambda c: 7 + 5 * c)
        _line_wait_cover(trace, frames, oversample, int(oversample * tick), cover)
    wanted = ("from_STOP1", "from_STOP2", "held_over_a_bit", "pulse_filtered", "edge_held",
              "adopted_in_line_wait", "good_frame_after")
    missing = [name for name in wanted if not cover[name]]
    assert not missing, f"LINE_WAIT paths not exercised: {missing} ({dict(cover)})"
    _self_check.line_wait_cover = dict(cover)
    # Streams aimed at the start-edge lock: a frame takes the falling edge
    # that ends a high run released through high_early, and the edge loaded
    # before a run that no clock sample extends; with the random streams
    # above, loads in the cycle after a high_early release.
    edge_rng = random.Random("rx-model-self-check-start-edge")
    edge_cover = Counter()
    for trial in range(start_edge_count):
        oversample, pend, transitions, end, runs = _start_edge_trial(edge_rng)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        trace, frames = _compare(f"start edge {trial}", model, pend, transitions, end,
                                 oversample, lambda c: 11 + 3 * c)
        releases = set(trace["early_releases"])
        edge_cover["release_then_load"] += sum(c - 1 in releases for c in trace["edge_loads"])
        for shape, fall in runs:
            following = [f for f in frames if f.start_cycle > fall]
            if not following:
                continue
            if following[0].edge_cycle == fall:
                edge_cover[f"{shape}_taken_os{oversample}"] += 1
                edge_cover["early_release_taken"] += fall - 1 in releases
            elif following[0].edge_cycle < fall:
                edge_cover[f"{shape}_held_os{oversample}"] += 1
    wanted = ("early_taken_os8", "early_taken_os16", "on_tick_held_os8", "on_tick_held_os16",
              "late_taken_os8", "late_taken_os16", "release_then_load", "early_release_taken")
    missing = [name for name in wanted if not edge_cover[name]]
    assert not missing, f"start-edge lock paths not exercised: {missing} ({dict(edge_cover)})"
    assert not edge_cover["early_held_os8"] and not edge_cover["early_held_os16"], \
        f"a high run from the clock before its first tick sample held the lock ({edge_cover})"
    _self_check.start_edge_cover = dict(edge_cover)
    _self_check.disabled_edge_cover = _disabled_edge_check()
    _self_check.long_at_enable = _disabled_edge_check.long_at_enable
    _self_check.stop_pulse_cover = _stop_pulse_check()
    _self_check.back_to_back_cover = _back_to_back_check()
    _self_check.next_edge_cover = _next_edge_check()
    _clear_check()
    _self_check.clear_cover = _clear_check.cover
    _self_check.start_estimate_cover = _start_estimate_check()
    _self_check.stop_set_cover = _stop_set_check()
    _self_check.start_pulse_cover = _start_pulse_check()
    _self_check.reported = _reported_check()
    _self_check.stop_ref_cover = _stop_ref_check(defer=defer)
    _self_check.stop_ref_example = _stop_ref_check.example
    _self_check.stop_ref_bound_example = _stop_ref_check.bound_example
    _self_check.seven_sample_example = _seven_sample_example_check()
    _self_check.start_bit_sweep_cover = _start_bit_sweep_check()
    _self_check.idle_three_high = _idle_three_high_check()
    _self_check.seven_sample_cover = _seven_sample_check()
    _self_check.idle_pulse_pair_cover = _idle_pulse_pair_check()
    _self_check.low_run_cover = _low_run_check()
    _self_check.one_pulse_cover = _one_pulse_check()
    _self_check.defer_cover = _defer_check()
    _self_check.long_alt_cover = _long_alt_check()
    wanted = ("B_in_start", "A_in_start", "B_in_deferral", "A_in_deferral", "dropped_deferred")
    missing = [name for name in wanted if not _compare.alt_cover[name]]
    assert not missing, f"start edge in reserve paths not exercised: {missing} " \
        f"({dict(_compare.alt_cover)})"
    _self_check.long_alt_paths = dict(_compare.alt_cover)
    _self_check.not_as_sent = _stop_ref_check.not_as_sent + [
        f"{check}: {text}" for check, text in _FINDINGS]
    _self_check.findings_by_check = dict(Counter(check for check, _ in _FINDINGS))
    _self_check.seven_sample = dict(_SEVEN_SAMPLE)
    _self_check.shift_zero_cover = dict(_shift_zero_check.cover)
    # The lead of every start of the random and start-edge streams against
    # the rule read directly is checked there too (below, on fresh runs).
    lead_rng = random.Random("rx-model-self-check-lead")
    for trial in range(100):
        oversample, pend, transitions, end = _random_trial(lead_rng)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        trace, _ = _compare(f"lead {trial}", model, pend, transitions, end, oversample,
                            lambda c: c)
        if oversample == 8:
            assert model.starts == _lead_oracle(trace), (trial, model.starts)
    # Tick generator: count law and phase continuity against a plain loop.
    for trial in range(50):
        schedule = [(-1, rng.randint(0, 1 << 24))]
        # distinct change cycles: two changes in one cycle have no order
        for change in sorted(rng.sample(range(3001), rng.randint(0, 4))):
            schedule.append((change, rng.choice(
                [0, 1, 618475, 1 << 23, (1 << 23) + 1, (1 << 24) - 1, rng.randint(1, 1 << 24)])))
        schedule = [(c, min(v, (1 << 24) - 1)) for c, v in schedule]
        got = tick_cycles(schedule, 3000)
        acc, inc, want = 0, schedule[0][1], []
        changes = dict(schedule[1:])
        for cycle in range(3000):
            total = acc + inc
            acc = total % (1 << 24)
            if total >> 24:
                want.append(cycle)
            inc = changes.get(cycle, inc)
        assert got == want, (trial, schedule)
    return count


if __name__ == "__main__":
    print(f"rx_model self-check: {_self_check(defer=True)} random channel streams agree "
          f"(adoptions: "
          f"{_self_check.adopt_cover}), and the LINE_WAIT streams: "
          f"{_self_check.line_wait_cover}, the start-edge streams: "
          f"{_self_check.start_edge_cover}, the ts_clear streams: {_self_check.clear_cover}, "
          f"the start-estimate streams: {_self_check.start_estimate_cover}, the "
          f"disabled-edge streams: {_self_check.disabled_edge_cover}, the stop-pulse "
          f"streams: {_self_check.stop_pulse_cover}, the back-to-back pulse streams: "
          f"{_self_check.back_to_back_cover}, the next-edge streams: "
          f"{_self_check.next_edge_cover}, the stop-set sweep: {_self_check.stop_set_cover}, "
          f"the start-pulse sweep: {_self_check.start_pulse_cover}")
    for name, result in _self_check.reported.items():
        records = [(f"{data:#04x}", ts, *flags) for data, ts, *flags in result["records"]]
        print(f"reported case {name}: records (data, ts, parity_err, framing_err, brk) "
              f"{records}; starts (cycle, lead) {result['starts']}; set cycles "
              f"{result['sets']}; false starts {result['false_starts']}; long starts (cycle, "
              f"base, state entered) {result['long_starts']}; start edge in reserve "
              f"(cycle, re-qualification tick, how) {result['long_alts']}")
    print(f"the stop-reference streams: {_self_check.stop_ref_cover}; the 8x runs against "
          f"S the last stop sample tick and S from the base edge: "
          f"{_self_check.shift_zero_cover}")
    example = _self_check.stop_ref_example

    def records_of(records):
        return [(f"{data:#04x}", ts, *flags) for data, ts, *flags in records]

    print(f"stop reference example: records (data, ts, parity_err, framing_err, brk) "
          f"{records_of(example['records'])}; starts (cycle, lead) {example['starts']}; "
          f"shifts {example['shifts']}; long starts (cycle, base, state) "
          f"{example['long_starts']}; with S the last stop sample tick "
          f"{records_of(example['before'])}")
    bound = _self_check.stop_ref_bound_example
    print(f"stop reference bound example, frames {STOP_REF_BOUND_EXAMPLE[2]} and "
          f"{STOP_REF_BOUND_EXAMPLE[2] + 1}: records (data, edge, parity_err, framing_err, "
          f"brk) {records_of(bound['records'])}, starts (cycle, lead, shift) "
          f"{bound['starts']}; with S from the base edge {records_of(bound['base_records'])}, "
          f"starts {bound['base_starts']}; frames in the second row with Y two ticks after "
          f"A {bound['second_row']}")
    seven = _self_check.seven_sample_example
    print(f"seven-sample start bit example: records (data, edge, parity_err, framing_err, "
          f"brk) {records_of(seven['records'])}; starts (cycle, lead) {seven['starts']}; "
          f"long starts (cycle, base, state) {seven['long_starts']}; false starts "
          f"{seven['false_starts']}")
    print(f"the start-bit sweep: {_self_check.start_bit_sweep_cover}; idle pulse before "
          f"three high tick samples: {_self_check.idle_three_high}; the seven-sample start "
          f"bits: {_self_check.seven_sample_cover}; idle pulse pairs: "
          f"{_self_check.idle_pulse_pair_cover}; the low-run measure: "
          f"{_self_check.low_run_cover}; the one-pulse streams: {_self_check.one_pulse_cover}; "
          f"the deferred starts: {_self_check.defer_cover}; the reported long starts over "
          f"adoptions: {_self_check.long_alt_cover}; the long starts with the start edge in "
          f"reserve, by outcome and where it was taken, in every comparison: "
          f"{_self_check.long_alt_paths}")
    print(f"disabled-edge episodes whose low stretch at the enable is long (spec 4.6, from "
          f"its first cycle, before the enable), with edge_lock clear and so no long start "
          f"(spec 4.3), each frame checked as sent: "
          f"{len(_self_check.long_at_enable)} (trial, enable cycle, the stretch's first cycle "
          f"and its last long cycle): {_self_check.long_at_enable}")
    print(f"frames with a seven-sample start bit decoded as sent (spec 4.3, \"Long start\"): "
          f"{sum(_self_check.seven_sample.values())} (by check: {_self_check.seven_sample}); "
          f"not as sent: any, among the findings below")
    for text in _self_check.not_as_sent:
        print(text)
    assert not _self_check.not_as_sent, (
        f"{len(_self_check.not_as_sent)} frames not as sent or outside a margin (by check: "
        f"{_self_check.findings_by_check}, and stop-reference streams)")
