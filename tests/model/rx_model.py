"""Cycle-exact reference model of the tick generator, glitch filter and receiver,
alone and chained as in one ot_channel (spec sections 2.3, 3, 4), written from
the specification, frames across an arm (ts_clear, spec 4.4), the frame
register (spec 4.5), the capture bit and the in-flight flag (spec 7.3)
included. It steps on ticks, line events and clears, never per clock. Cycle
k is the period that begins with the k-th rising edge after reset release.
ACC_W is a parameter of the channel model (16..32).
"""
import copy
from bisect import bisect_right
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
# The 8x start estimate (spec 4.3). ``age`` counts ticks from the first low
# tick sample of the start edge the edge register takes, ``next_age`` from
# that of the next edge (the first falling edge after it on a high filtered
# line while the register is locked; without one it equals ``age``); both
# saturate at 7. Where the start edge lies against the previous frame's last
# stop sample tick S picks the edge the samples follow (base) and the one
# they stay at most LATE_MAX ticks after (bound): est = min(base, max(4,
# bound - 2)), at most 5, lead = est - 2. A low pulse before the edge, or the
# first start edge after an enable, can leave the filter's count short of
# saturation and the estimate at 0 or 1. A negative lead starts tcnt at
# OVERSAMPLE + lead, and START counts through OVERSAMPLE-1 to 0 on its way
# to HALF-1; a lead of 3 starts it at HALF-1.
AGE_MAX, FLIP_AGE_MAX, LATE_MAX, FILTER_DELAY = 7, 4, 2, 2
EST_MAX = AGE_MAX - LATE_MAX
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

    def step(self, sync, tick, prev=None):
        """One cycle: ``sync`` the input in it, ``tick`` the tick in it,
        ``prev`` the input one cycle earlier (None: the one given to the last
        step, for a caller that steps every cycle)."""
        if prev is None:
            prev = self.prev
        if self.flip_wait:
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
    """The 8x estimate ``est`` of spec 4.3, read in the HUNT->START cycle:
    the samples follow the next edge when the start edge came before S with
    the line high on S or the tick after it, the next edge but at most
    LATE_MAX ticks after the start edge when it came before S otherwise or
    on S or the tick after it, else the start edge; moved towards the flip
    from an edge more than FLIP_AGE_MAX ticks before it, but no more than
    LATE_MAX ticks past the bound."""
    if edge_in_frame and stop_gap:
        base = bound = next_age
    elif edge_in_frame or edge_at_stop:
        base, bound = max(next_age, age - LATE_MAX), age
    else:
        base = bound = age
    return min(base, max(FLIP_AGE_MAX, bound - LATE_MAX))


def vote_os8(hist, phist, sync):
    """The 8x sample value (spec 4.3) as (bv, newest). ``v`` is the majority
    of the five votes ``s = hist[3], hist[2], hist[1], hist[0], sync``
    (oldest first); a bare run is exactly three votes of ``v``,
    consecutive, with the clock sample before the first of them
    (``phist``) not ``v``. A bare run at s[0..2] or s[1..3] gives ``!v``;
    one at s[2..4] (the newest run) gives ``v`` now and ``newest``: the
    next cycle's sync decides it. ``hist[0]`` and ``phist[0]`` are the
    newest."""
    votes = [hist[3], hist[2], hist[1], hist[0], sync]
    before = [phist[3], phist[2], phist[1]]
    value = int(sum(votes) >= 3)
    places = [index for index, vote in enumerate(votes) if vote == value]
    bare = len(places) == 3 and places[2] - places[0] == 2 and before[places[0]] != value
    if bare and places[0] < 2:
        return value ^ 1, False
    return value, bare


def glitch_filter_run(ticks, line_transitions, end_cycle=None):
    """ot_glitch_filter: transitions of line_o for given tick cycles and line_i.

    line_transitions: (cycle, level) of line_i as seen in that cycle. The
    output changes in the cycle after a tick that completes a flip, or in the
    cycle after the tick through ``flip_wait`` (line_o = line_i there)."""
    line_in = Levels(line_transitions)
    filt = GlitchFilter()
    out = []
    tick_list = sorted(ticks)
    index, cycle = 0, -1
    while True:
        following = tick_list[index] if index < len(tick_list) else NEVER
        if filt.flip_wait:
            following = min(following, cycle + 1)
        if following == NEVER or (end_cycle is not None and following >= end_cycle):
            break
        cycle = following
        tick = index < len(tick_list) and tick_list[index] == cycle
        if tick:
            index += 1
        sync = line_in.at(cycle)
        out.append((cycle, filt.output(sync)))
        filt.step(sync, tick, line_in.at(cycle - 1))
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
    start_cycle: int = 0        # HUNT -> START cycle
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

    def __init__(self, oversample, acc_w, ts_of):
        self.os = oversample
        self.half = oversample // 2
        self.acc_w = acc_w
        self.ts_of = ts_of
        self.frames = []
        self.dropped = []           # frames dropped across an arm, in line order
        self.false_starts = []
        # (HUNT->START cycle, lead): the 8x start estimate (spec 4.3), 0 at 16x
        self.starts = []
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
        # (spec 4.3, STOP1 and STOP2): LINE_WAIT, not HUNT.
        self.stop_high_line_low = []
        self.state_changes = [(-1, HUNT)]
        self.adopt_cycles = []
        self.adopt_changed = []     # per adoption: the settings changed
        self.line_changes = []

    # ------------------------------------------------------------- the loop
    def run(self, end_cycle, ticks=None, line=None, sync=None, cfg_schedule=None,
            pending=None, hit_at=None, hit_of=None, acc=None, ts_clear=(), adopt_at=(),
            capture_at=None, fire_at=None):
        """Exactly one of (ticks, acc) and one of (line, filter from sync);
        exactly one of (cfg_schedule, pending). ts_clear: every cycle in which
        ts_clear_i is high (three per arm at the top level, spec 4.4).
        adopt_at: cycles with adopt_i high (receiver alone; the channel
        computes its own adoptions from ``pending``). capture_at(cycle): the
        controller's capture signal (None: 0); fire_at(cycle): its fire flop,
        which gates the hit into the frame's trigger field (None: 1)."""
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
        # before hist[k]; age counts ticks from the first low tick sample at
        # or after the start edge the edge register takes (edge_new: it
        # loaded and no tick has taken it yet), next_age from the one at or
        # after the next edge (next_wait: the register loaded and no tick has
        # taken a next edge since; next_new: one fell and no tick has taken
        # it yet)
        hist, phist, age, edge_new = [1, 1, 1, 1], [1, 1, 1, 1], AGE_MAX, False
        next_age, next_wait, next_new = AGE_MAX, False, False
        # Where the start edge lies against the last stop sample tick S of a
        # frame, decided on the tick that resets age; stop_recent: the last
        # tick was S; stop_gap: sync high on S or on the tick after it.
        edge_in_frame, edge_at_stop, stop_recent, stop_gap = False, False, False, False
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
            # -- sample value (spec 4.3): the filtered line at 16x; at 8x the
            # vote of this cycle's synchronized line and the four tick
            # samples before it
            bv, newest = vote_os8(hist, phist, sync_now) if self.os == 8 else (line_now, False)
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
            sync_fall = fall_index < len(sync_falls) and sync_falls[fall_index] == cycle
            if sync_fall:
                fall_index += 1
            clear = cycle in clear_set
            # -- adoption (spec 2.3): adopt = pend & (idle | same); only a
            # changing adoption (adopt_i of the receiver alone) holds HUNT
            adopting, adopt_cfg = False, None
            holds_start = cycle in adopt_in
            if pending is not None:
                index = bisect_right(pend_cycles, cycle) - 1
                if index >= 0 and pend_cycles[index] > last_adopt:
                    adopt_cfg = clamp_ch_cfg(pending[index][1], self.acc_w)
                    same = adopt_cfg == active
                    adopting = state in IDLE_STATES or same
                    holds_start = adopting and not same

            new_state = state
            # the frame's last stop sample tick S (spec 4.3): the first
            # stop's with one stop bit, the second's with two
            last_stop_tick = False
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
            edge_load = sync_fall and not edge_lock
            run_passed = sync_now == 1 and (
                high_ticks == HIGH_TICKS_MAX
                or (tick and high_ticks == HIGH_TICKS_MAX - 1 and high_early))
            if not cur_cfg.enable:
                new_lock = 0
            elif edge_load:
                new_lock = 1
            elif run_passed:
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
            if clear and frame is not None and state not in (HUNT, LINE_WAIT, BREAK_WAIT) \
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
                tcnt = 0
                if not cur_cfg.enable and line_now == 0:
                    # a channel enabled while its line is low starts on a real edge
                    new_state = LINE_WAIT
                elif cur_cfg.enable and line_now == 0 and not holds_start:
                    frame = RxFrame(start_cycle=cycle, ts=edge_reg, edge_cycle=edge_cycle,
                                    cfg=cur_cfg)
                    if edge_stale >= 0 or clear:
                        frame.dropped = 1
                        frame.drop_cycle = edge_stale if edge_stale >= 0 else cycle
                    frame.gap = int(cur_cfg.idle_gap != 0
                                    and idle_ticks >= cur_cfg.idle_gap * self.os)
                    idle_ticks = 0
                    data = 0
                    new_state = START
                    # samples placed for the edge the start edge's place
                    # picks, moved towards the flip from one long before
                    # it, but no more than two ticks past the bound (spec
                    # 4.3)
                    est = start_estimate(age, next_age, edge_in_frame, edge_at_stop, stop_gap)
                    lead = est - FILTER_DELAY if self.os == 8 else 0
                    self.starts.append((cycle, lead))
                    if self.os == 8:
                        # a negative lead starts tcnt a full bit count short
                        assert LEAD_MIN <= lead <= LEAD_MAX, \
                            f"8x lead {lead} in the HUNT->START cycle {cycle}"
                        tcnt = lead % self.os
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
                        if newest:
                            new_state, tcnt, bit_index = DATA, 0, 0
                            late_fix = ("start",)
                        elif bv == 0:
                            new_state, tcnt, bit_index = DATA, 0, 0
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
                    last_stop_tick = state == STOP2 or not cur_cfg.two_stop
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
            edge_reg, edge_cycle, edge_stale = new_edge, new_edge_cycle, new_edge_stale
            # The cycle after high_ticks reaches 3 under a lock decides the
            # release: it must be looked at.
            lock_due = bool(new_lock) and new_high == HIGH_TICKS_MAX and high_ticks != new_high
            high_ticks, edge_lock = new_high, new_lock
            # -- 8x vote registers: every tick, in every state
            if self.os == 8:
                raw_edge = sync_now == 0 and (edge_load or edge_new)
                # the next edge: a falling edge on a high filtered line that
                # the lock keeps out of the edge register, the first after
                # the start edge (next_wait)
                next_fall = sync_fall and line_now == 1 and not edge_load
                next_edge = sync_now == 0 and next_wait and (next_fall or next_new)
                if tick and raw_edge:
                    # the start edge's place against the last stop sample tick
                    edge_at_stop = last_stop_tick or stop_recent
                    edge_in_frame = not edge_at_stop and state in (DATA, PARITY, STOP1, STOP2)
                elif edge_load:
                    edge_in_frame = edge_at_stop = False
                if tick:
                    age = 0 if raw_edge else min(age + 1, AGE_MAX)
                    next_age = 0 if raw_edge or next_edge else min(next_age + 1, AGE_MAX)
                    hist = [sync_now] + hist[:3]
                    phist = [sync_levels.at(cycle - 1)] + phist[:3]
                    if last_stop_tick:
                        stop_gap = sync_now == 1
                    elif stop_recent:
                        stop_gap = stop_gap or sync_now == 1
                    stop_recent = last_stop_tick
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

            # -- glitch filter (spec 4.2), channel only: a tick or a
            # flip_wait cycle steps it; the cycle after either is looked at
            line_changed = False
            if line_levels is None and (tick or filt.flip_wait):
                filt.step(sync_now, tick, sync_levels.at(cycle - 1))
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

            if new_state != state:
                self.state_changes.append((cycle + 1, new_state))
            changed = new_state != state or line_changed or cfg_changed or holds_start
            changed = changed or lock_due or late_fix is not None or stop_due is not None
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
            following = min(candidates)
            cycle = max(cycle + 1, following) if following != NEVER else end_cycle
        return self.frames

    # ------------------------------------------------------------- helpers
    def _after_frame(self, stop_sample, line_now, cycle):
        """The state after a completed frame (spec 4.3, STOP1 and STOP2):
        HUNT only with the last stop sample 1 and the filtered line high; at
        8x the vote can read a stop bit high while a pulse still delays the
        filter's rise, and hunting then would start on that low level."""
        if stop_sample == 1 and line_now == 0:
            self.stop_high_line_low.append(cycle)
        return HUNT if stop_sample == 1 and line_now == 1 else LINE_WAIT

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
        index = bisect_right([c for c, _ in self.state_changes], cycle)
        return self.state_changes[index - 1][1]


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
        self.engine = _RxEngine(self.oversample, self.acc_w, ts_of)
        acc = PhaseAccumulator(self.acc_w, 0)
        frames = self.engine.run(end_cycle, sync=sync, pending=self.pending,
                                 acc=acc, hit_of=hit_of, ts_clear=self.ts_clear,
                                 capture_at=capture_at, fire_at=fire_at)
        self.adopt_cycles = self.engine.adopt_cycles
        self.adopt_changed = self.engine.adopt_changed
        self.dropped = self.engine.dropped
        self.false_starts = self.engine.false_starts
        self.starts = self.engine.starts
        self.late_fixes = self.engine.late_fixes
        self.late_stops = self.engine.late_stops
        self.line_changes = self.engine.line_changes
        self.stop_high_line_low = self.engine.stop_high_line_low
        return frames


class UartRxModel:
    """ot_uart_rx alone: tick_i, line_i (filtered), sync_i, cfg_i and hit_i
    given per cycle as lists and schedules."""

    def __init__(self, oversample=16):
        self.oversample = oversample
        self.dropped = []
        self.engine = None

    def run(self, ticks, line_transitions, sync_transitions, cfg_schedule, end_cycle,
            ts_of=lambda c: c, hit_at=lambda c: 0, ts_clear_cycles=(), arm_cycles=(),
            adopt_cycles=(), capture_at=None):
        """cfg_schedule: [(cycle, clamped ChCfg)] for cfg_i from that cycle on;
        its first entry should be at cycle -1 or 0. ts_clear_cycles: every
        cycle with ts_clear_i high; arm_cycles: arm_start cycles, each
        expanded to its three-cycle window (see RxModel.run). Dropped frames
        go to ``self.dropped``; the frame register's discard is FrameRegister's.
        adopt_cycles: cycles with adopt_i high (no start in them);
        capture_at(cycle): capture_i (None: 0)."""
        self.ts_clear = sorted(set(ts_clear_cycles) | set(ts_clear_window(arm_cycles)))
        self.engine = _RxEngine(self.oversample, ACC_W, ts_of)
        schedule = sorted(cfg_schedule, key=lambda item: item[0])
        frames = self.engine.run(end_cycle, ticks=sorted(ticks),
                                 line=Levels(line_transitions),
                                 sync=Levels(sync_transitions),
                                 cfg_schedule=schedule, hit_at=hit_at,
                                 ts_clear=self.ts_clear, adopt_at=adopt_cycles,
                                 capture_at=capture_at)
        self.false_starts = self.engine.false_starts
        self.starts = self.engine.starts
        self.late_fixes = self.engine.late_fixes
        self.late_stops = self.engine.late_stops
        self.dropped = self.engine.dropped
        self.stop_high_line_low = self.engine.stop_high_line_low
        return frames

    def idle_at(self, cycle, line_levels=None):
        """idle_o: HUNT, BREAK_WAIT or LINE_WAIT (spec 12)."""
        return self.engine.state_at(cycle) in IDLE_STATES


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
    # the last stop sample tick S) and sgap (stop_gap).
    regs = dict(meta=1, sync=1, sync_prev=1, acc=0, tick=0, cnt=3, line=1, fw=0, pre=(1, 1),
                hist=(1, 1, 1, 1), phist=(1, 1, 1, 1), age=7, enew=0, nage=7, nwait=0, nnew=0,
                einf=0, eats=0, srec=0, sgap=0,
                fix=None, sdue=None,
                state=HUNT, tcnt=0, bit=0, data=0, par=0, idle=0, edge=0,
                estale=0, fstale=0, dd=0, ecyc=-1, fv=0, freg=None,
                high=HIGH_TICKS_MAX, early=1, lock=0, tick_lock=0)
    clears = set(ts_clear)
    valid_trace, taken, discarded, start_loads, false_starts = [], [], [], [], []
    # (HUNT->START cycle, lead), the ticks that reset the 8x age and those
    # that take a next edge, and the last stop sample ticks S
    starts, age_resets, next_resets, last_stop_ticks = [], [], [], []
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
    # Completions with the last stop sample 1 on a low filtered line.
    stop_high_line_low = []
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
            votes = (hist[3], hist[2], hist[1], hist[0], regs["sync"])
            bv = int(sum(votes) >= 3)
            carried = sum(1 for vote in votes if vote == bv)
            for first in range(3):
                if carried == 3 and votes[first:first + 3] == (bv,) * 3 \
                        and (phist[3], phist[2], phist[1])[first] != bv:
                    if first == 2:
                        newest = True       # decided by the next cycle's sync
                    else:
                        bv ^= 1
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
        # Adoption (spec 2.3), decided from this cycle's flops: a pending copy
        # at an idle point, or one whose clamped settings equal the active ones.
        pend_index = max([i for i, (c, _) in enumerate(pending) if c <= cycle], default=-1)
        flag = pend_index >= 0 and pending[pend_index][0] > last_adopt
        candidate = clamp_ch_cfg(pending[pend_index][1], acc_w) if flag else None
        adopt_now = flag and (state in (HUNT, BREAK_WAIT, LINE_WAIT) or candidate == active)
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
        # 8x start estimate (spec 4.3): a tick resets the age on the first low
        # tick sample at or after the start edge the edge register takes
        # (loaded in this cycle, or loaded before with enew still set).
        load_now = regs["sync"] == 0 and regs["sync_prev"] == 1 and not regs["lock"]
        raw_edge = regs["sync"] == 0 and (load_now or regs["enew"])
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
        # load counts (nwait), on its first low tick sample.
        locked_fall = regs["sync"] == 0 and regs["sync_prev"] == 1 and regs["lock"] and line
        takes_next = tick and regs["sync"] == 0 and regs["nwait"] and (locked_fall or regs["nnew"])
        if takes_next:
            next_resets.append(cycle)
        if load_now:
            nxt["nwait"], nxt["nnew"] = 1, 0
        elif takes_next:
            nxt["nwait"], nxt["nnew"] = 0, 0
        elif locked_fall and regs["nwait"]:
            nxt["nnew"] = 1
        # S: the stop sample tick of the frame's last stop bit.
        at_s = bool(tick) and regs["tcnt"] == oversample - 1 and (
            state == STOP2 or (state == STOP1 and not cfg.two_stop))
        if at_s:
            last_stop_ticks.append(cycle)
        if tick and raw_edge:
            nxt["eats"] = int(at_s or bool(regs["srec"]))
            nxt["einf"] = int(not nxt["eats"] and state in (DATA, PARITY, STOP1, STOP2))
        elif load_now:
            nxt["eats"] = nxt["einf"] = 0
        total = regs["acc"] + cfg.baud_inc
        nxt["acc"] = total % (1 << acc_w)
        nxt["tick"] = total >> acc_w
        cnt, line_q = regs["cnt"], regs["line"]
        if regs["fw"]:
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
                nxt["age"] = 0 if raw_edge else min(regs["age"] + 1, 7)
                nxt["nage"] = 0 if raw_edge or takes_next else min(regs["nage"] + 1, 7)
                nxt["srec"] = int(at_s)
                if at_s:
                    nxt["sgap"] = regs["sync"]
                elif regs["srec"]:
                    nxt["sgap"] = regs["sgap"] | regs["sync"]
                nxt["hist"] = (regs["sync"],) + hist[:3]
                nxt["phist"] = (regs["sync_prev"],) + regs["phist"][:3]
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
        if fall and not regs["lock"]:
            nxt["lock"] = 1
        if not cfg.enable:
            nxt["lock"] = 0
        if fall and not regs["tick_lock"]:
            nxt["tick_lock"] = 1
        elif run_passed:
            nxt["tick_lock"] = 0
        if fall and not regs["lock"] and regs["tick_lock"]:
            unlocked_loads.append((cycle, int(bool(cfg.enable))))
        if fall and not regs["lock"]:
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
            if stop_sample and not line:
                stop_high_line_low.append(cycle)
            return HUNT if stop_sample and line else LINE_WAIT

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
            nxt["tcnt"] = 0
            if tick and line:
                nxt["idle"] = min(regs["idle"] + 1, IDLE_TICKS_MAX)
            if not cfg.enable and not line:
                nxt["state"] = LINE_WAIT
            elif cfg.enable and not line and not adopt_change:
                frame = RxFrame(start_cycle=cycle, ts=regs["edge"], edge_cycle=regs["ecyc"],
                                cfg=cfg)
                frame.gap = int(cfg.idle_gap != 0 and regs["idle"] >= cfg.idle_gap * oversample)
                nxt.update(idle=0, data=0, state=START, fstale=int(regs["estale"] or clear))
                if oversample == 8:
                    # the edge the samples follow (base) and the one they
                    # stay at most two ticks after (bound), by the start
                    # edge's place against S; at most four ticks before the
                    # flip unless that passes the bound by more than two
                    age, nage = regs["age"], regs["nage"]
                    if regs["einf"] and regs["sgap"]:
                        follow, limit = nage, nage
                    elif regs["einf"] or regs["eats"]:
                        follow, limit = max(nage, age - 2), age
                    else:
                        follow, limit = age, age
                    lead = min(follow, max(4, limit - 2)) - 2
                    assert LEAD_MIN <= lead <= LEAD_MAX, f"8x lead {lead} in cycle {cycle}"
                    # tcnt = 8 + lead for a negative lead
                    nxt["tcnt"] = oversample + lead if lead < 0 else lead
                    starts.append((cycle, lead))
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
        if flag and state == LINE_WAIT:
            line_wait_pending.append(cycle)
        if adopt_now:
            active = candidate
            last_adopt = cycle
            adopts.append(cycle)
        # keep the synchronizer values of this cycle; the rest advance
        for key in ("acc", "tick", "cnt", "line", "fw", "pre", "hist", "phist", "age", "enew",
                    "nage", "nwait", "nnew", "einf", "eats", "srec", "sgap", "fix", "sdue",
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
                     last_stop_ticks=last_stop_ticks,
                     ticks=ticks_seen, sync=sync_seen, line=line_seen,
                     kept_runs=kept_runs, stop_high_line_low=stop_high_line_low,
                     late_stops=late_stops,
                     unlocked_loads=unlocked_loads,
                     valid=valid_trace, taken=taken, discarded=discarded)
    return frames, adopts, dropped


FIELDS_CMP = ("start_cycle", "data_done_cycle", "stop_tick_cycle", "strobe_cycle",
              "done_cycle", "ts", "edge_cycle", "line_done_cycle", "data", "parity_err",
              "framing_err", "stop1_err", "brk", "gap", "good", "trigger", "hit", "capt")


def _compare(trial, model, pend, transitions, end, oversample, ts_of, ts_clear=(),
             ready=lambda c: 1, arm_cycles=(), capture=None, fire=None):
    """Runs both implementations; frames (completed and dropped), adoptions,
    the receiver state and frame_valid in every cycle, and the frames taken
    from and discarded in the frame register must agree. ts_clear and
    arm_cycles as for RxModel.run. Returns the per-clock trace (with the
    FrameRegister under "register") and the completed frames."""
    got = model.run(transitions, end, ts_of, ts_clear_cycles=ts_clear, arm_cycles=arm_cycles,
                    capture_at=capture, fire_at=fire)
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
    assert model.engine.late_stops == trace["late_stops"], (
        trial, "settled stop samples differ", model.engine.late_stops, trace["late_stops"])
    assert model.engine.stop_high_line_low == trace["stop_high_line_low"], (
        trial, "completions on a low line differ", model.engine.stop_high_line_low,
        trace["stop_high_line_low"])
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
    return trace, got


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
    it, and LINE_WAIT entered after a last stop sample of 1 on a low
    filtered line (8x)."""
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
    cover["stop_high_line_low"] += len(trace["stop_high_line_low"])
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

    def hold(new_level, count):
        """sync_i at new_level for the next count tick samples."""
        nonlocal pos
        move(new_level, rng.randint(ticks[pos - 1] + 1, ticks[pos]))
        pos += count

    for _ in range(groups):
        hold(0, rng.randint(2, 8) if oversample == 16 else rng.randint(2, 5))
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
    and 0. Returns the counts."""
    import random
    from collections import Counter
    rng = random.Random("rx-model-self-check-disabled-edge")
    cover = Counter()
    for trial in range(count):
        oversample, pend, transitions, end, arms, plan = _disabled_edge_trial(rng)
        model = RxModel(oversample)
        for item in pend:
            model.set_cfg(*item)
        ts_of = lambda c: 9 + 5 * c  # noqa: E731  distinct value per cycle
        trace, frames = _compare(f"disabled edge {trial}", model, pend, transitions, end,
                                 oversample, ts_of, arm_cycles=arms)
        assert model.adopt_cycles == [c for c, _ in pend], (trial, model.adopt_cycles, pend)
        assert not model.dropped, (trial, "frames dropped", model.dropped)
        got = [(f.edge_cycle, f.ts, f.data, f.parity_err, f.framing_err, f.brk) for f in frames]
        want = [(item[2], ts_of(item[2]), item[5], 0, 0, 0) for item in plan]
        assert got == want, (trial, plan, got)
        unlocked = dict(trace["unlocked_loads"])
        lead_of = dict(model.starts)
        if oversample == 8:
            assert model.starts == _lead_oracle(trace), (trial, model.starts)
        for (kind, _, start, high, armed, _, low, low_at_enable), frame in zip(plan, frames):
            assert unlocked.get(start) == 1, (trial, "start edge not one a lock kept out",
                                              kind, start, trace["unlocked_loads"])
            cover[kind] += 1
            cover[f"high_{high}_os{oversample}"] += 1
            cover["armed_kept"] += armed
            cover[f"low_at_enable_os{oversample}"] += low_at_enable
            if oversample == 8:
                lead = lead_of[frame.start_cycle]
                assert lead == min(0, high - low), (trial, kind, start, high, low, lead)
                cover[f"lead_{lead}".replace("-", "minus")] += 1
        cover["disabled_loads_let_in"] += sum(1 for _, enable in unlocked.items() if not enable)
    wanted = list(DISABLED_KINDS) + ["armed_kept", "disabled_loads_let_in"] + [
        f"high_{high}_os{os}" for high in range(3) for os in (8, 16)] + [
        "low_at_enable_os8", "low_at_enable_os16", "lead_minus2", "lead_minus1", "lead_0"]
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
    the first low tick sample at or after the start edge (the last load of
    the edge register before H whose first low tick sample is on E or
    before), B the one at or after the next edge (the first falling edge of
    sync after that load with the filtered line high, which the lock kept
    out of the register) if that is on E or before, else A; S the last stop
    sample ticks of the frames (trace "last_stop_ticks"). The row
    (PLACE_ROWS): "near_s" for A on S or on the tick after S; for A in
    DATA, PARITY, STOP1 or STOP2 "before_s_high" with sync high on the last
    S up to E or on the tick after it (up to E), else "near_s"; otherwise,
    or after a later load whose first low tick sample has not come,
    "later". Y and Z by the row, the samples placed for max(Y, min(E - 4,
    Z + 2)); A and B at most seven ticks before E, as far as the 3-bit ages
    reach. Returns {H: dict(row, E, A, B, Y, placed, est)}."""
    from bisect import bisect_left
    ticks = [cycle for cycle, tick in enumerate(trace["ticks"]) if tick]
    sync, line, states = trace["sync"], trace["line"], trace["states"]
    loads = trace["edge_loads"]
    load_set = set(loads)
    stops = [bisect_left(ticks, cycle) for cycle in trace["last_stop_ticks"]]
    stop_set = set(stops)

    def first_low(cycle):
        index = bisect_left(ticks, cycle)
        while index < len(ticks) and sync[ticks[index]]:
            index += 1
        return index

    out = {}
    for start, _ in trace["starts"]:
        last = bisect_left(ticks, start) - 1
        earlier = [(first_low(cycle), cycle) for cycle in loads if cycle < start]
        taken = [item for item in earlier if item[0] <= last]
        row = "later"
        if taken:
            first_a, load = max(taken)
            first_b = first_a
            falls = [cycle for cycle in range(load + 1, start)
                     if not sync[cycle] and sync[cycle - 1] and line[cycle]
                     and cycle not in load_set]
            if falls and first_low(falls[0]) <= last:
                first_b = first_low(falls[0])
            if not any(load < cycle < start for cycle in loads):
                if first_a in stop_set or first_a - 1 in stop_set:
                    row = "near_s"
                elif states[ticks[first_a]] in (DATA, PARITY, STOP1, STOP2):
                    recent = [index for index in stops if index <= last]
                    gap = bool(recent) and (sync[ticks[recent[-1]]] or (
                        recent[-1] + 1 <= last and sync[ticks[recent[-1] + 1]]))
                    row = "before_s_high" if gap else "near_s"
        else:
            first_a = first_b = last - AGE_MAX
        first_a = max(first_a, last - AGE_MAX)
        first_b = max(first_b, last - AGE_MAX)
        if row == "before_s_high":
            follow, bound = first_b, first_b
        elif row == "near_s":
            follow, bound = min(first_b, first_a + LATE_MAX), first_a
        else:
            follow, bound = first_a, first_a
        placed = max(follow, min(last - FLIP_AGE_MAX, bound + LATE_MAX))
        out[start] = dict(row=row, E=last, A=first_a, B=first_b, Y=follow, placed=placed,
                          est=last - placed)
    return out


def _lead_oracle(trace):
    """The lead of every start by spec 4.3's placement table
    (_start_placements): two ticks less than est, the distance of the tick
    the samples are placed for from E. Returns [(H, lead)]."""
    placements = _start_placements(trace)
    return [(start, placements[start]["est"] - FILTER_DELAY) for start, _ in trace["starts"]]


# Spec 4.3's margins at the start edge, in ticks from the frame's own first
# low tick sample: behind a low pulse in the previous frame's last stop bit
# the frame is placed for its own edge (a high pulse early in its start bit
# moves it by 0..+2), except one tick before it behind a pulse on S - 1 to
# S + 1 (the placement table's second row); a high pulse early in the start
# bit of a frame on a clean line moves it by 0..+2, a low pulse on an idle
# line less than three ticks before the start edge by -3..0. A high pulse
# on the start bit's first three tick samples leaves its first low tick
# sample three ticks late, and the table places the samples there: +3.
BEHIND_STOP_PULSE_OFFSETS = (0,)
BEHIND_START_PULSE_OFFSETS = (0, 1, 2)
BEHIND_PULSE_ON_S_OFFSETS = (-1,)
START_PULSE_OFFSETS = (0, 1, 2)
START_PULSE_ON_FIRST_SAMPLES_OFFSETS = (3,)
IDLE_PULSE_OFFSETS = (-3, -2, -1, 0)


# Start-bit shapes of the start-estimate streams (spec 4.3, 4.4): a high run
# of exactly three tick samples from the first one's clock to the third's
# (the longest pulse under two ticks where the tick spacing allows it; the
# filter rejects it) starting on the k-th low tick sample of the start bit,
# a high pulse of up to ceil(2P) clock samples anywhere in the start bit, a
# low pulse of up to ceil(2P) clock samples (or of exactly three tick
# samples) ending one or two tick samples before the start edge, a start
# edge on the clock of a tick sample with the line high for the one clock
# after the third low tick sample (the filter's flip abandoned, then
# completed on the fourth; the falling edge after that clock, on a high
# filtered line, is the next edge, which a start edge after S does not
# follow: lead 1, the samples placed for the start edge), or none. The
# placements spec 4.3's margins allow, in ticks from the start bit's first
# tick sample: 0..+2 after a high pulse in the start bit (+3 for a run on
# its first three tick samples, which leaves the first low one three ticks
# late), -3..0 after a low pulse just before it, 0 for the others.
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
            if rng.random() < 0.4:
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
        trace, frames = _compare(f"start estimate {trial}", model, pend, transitions, end, 8,
                                 lambda c: 5 + 3 * c)
        assert model.starts == _lead_oracle(trace), (trial, model.starts, _lead_oracle(trace))
        got = [(f.data, f.parity_err, f.framing_err, f.brk) for f in frames]
        assert got == [(data, 0, 0, 0) for _, _, data, _ in plan], (trial, plan, got)
        assert not model.false_starts, (trial, model.false_starts)
        placements = _start_placements(trace)
        for (shape, k, _, first_low), frame in zip(plan, frames):
            cover[shape if k < 0 else f"{shape}_{k}"] += 1
            offset = placements[frame.start_cycle]["placed"] - first_low
            allowed = START_PULSE_ON_FIRST_SAMPLES_OFFSETS if (shape, k) == (
                "rejected_high", 0) else START_BIT_OFFSETS[shape]
            assert offset in allowed, (trial, shape, k, first_low, frame, offset)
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


def _start_edges(sync_transitions, ticks):
    """The falling edges of sync that load the edge register (spec 4.4) on a
    channel enabled from before the first of them: a falling edge loads
    while the lock is clear, a load sets the lock, and a high run that
    passes (_high_run_passes) clears it."""
    loads, lock, rise = [], False, 0
    for cycle, level in normalize(sync_transitions):
        if level == 1:
            rise = cycle
            continue
        if lock and _high_run_passes(ticks, rise, cycle):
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
        place = placements[frame.start_cycle]
        assert place["placed"] == bisect_right(ticks, first_low), ("lock stream", frame, place)
        lead = place["est"] - FILTER_DELAY
        assert frame.stop_tick_cycle == ticks[_sample_tick_index(
            ticks, frame.start_cycle, lead, 9)], ("lock stream", frame)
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
                    place = placements[frame.start_cycle]
                    assert place["placed"] == item["first_low"], (label, item, frame, place)
                    lead = place["est"] - FILTER_DELAY
                    stop_tick = ticks[_sample_tick_index(ticks, frame.start_cycle, lead, stop1)]
                    assert frame.stop_tick_cycle == stop_tick, (label, item, frame)
                    assert frame.strobe_cycle == stop_tick + 1, (label, item, frame)
                    done = stop_tick if frame.brk else ticks[_sample_tick_index(
                        ticks, frame.start_cycle, lead, last_stop)]
                    assert frame.done_cycle == done + 1, (label, item, frame)
                    if behind:
                        lead = lead_of[frame.start_cycle]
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
    start bit) of a frame started in HUNT->START cycle ``start_cycle`` with
    ``lead``, by spec 4.3's sampling table: tick 4 + 8 * position - lead,
    tick 1 the first tick after that cycle."""
    return bisect_right(ticks, start_cycle) + 3 + 8 * position - lead


class _NextEdgeStream:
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

    def bits_of(self, data):
        bits = [0] + [(data >> k) & 1 for k in range(8)]
        if self.cfg.parity != PAR_NONE:
            bits.append((bin(data).count("1") + (self.cfg.parity == PAR_ODD)) % 2)
        return bits + [1]

    def edge(self, index, lag):
        return max(self.ticks[index] - lag, self.ticks[index - 1] + 1)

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

    def stimulus(self):
        """(pending copies, rx_i transitions, end cycle)."""
        levels = normalize(self.levels)
        end = self.ticks[self.pos + 24]
        return [(self.adopt, self.cfg)], [(c - 1, level) for c, level in levels], end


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
    high run frees the lock. Returns the counts."""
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
    assert not model.false_starts, (label, model.false_starts)
    assert len(frames) == len(stream.plan), (label, stream.plan, frames)
    loads = _start_edges([(c + 1, level) for c, level in transitions], ticks)
    for item, frame in zip(stream.plan, frames):
        where = (label, item, frame)
        first = item["first_low"]
        assert (frame.data, frame.parity_err, frame.framing_err, frame.brk) == (
            item["data"], 0, 0, 0), where
        edge_cycle = max(c for c in loads if c <= item["start_edge"])
        assert frame.edge_cycle == edge_cycle and frame.ts == ts_of(edge_cycle), where
        place = placements[frame.start_cycle]
        lead = place["est"] - FILTER_DELAY
        assert frame.stop_tick_cycle == ticks[_sample_tick_index(
            ticks, frame.start_cycle, lead, stop1)], where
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
            assert offset in allowed, where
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
            assert edge_cycle == item["start_edge"] and offset in (
                START_PULSE_ON_FIRST_SAMPLES_OFFSETS if on_first else START_PULSE_OFFSETS), where
            cover[f"start_pulse_{stream.rate}"] += 1
            cover[f"start_pulse_placed_{name}"] += 1
            cover["est_5_after_start_pulse"] += place["est"] == EST_MAX
        else:
            assert edge_cycle == (item["pulse_fall"] if item["kept"] else item["start_edge"]), \
                where
            assert offset in IDLE_PULSE_OFFSETS, where
            cover[f"idle_pulse_{stream.rate}"] += 1
            cover[f"idle_pulse_placed_{name}"] += 1
            cover["idle_pulse_kept" if item["kept"] else "idle_pulse_freed"] += 1
        cover["frames"] += 1


def _self_check(count=300, resync_count=200, start_edge_count=60):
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
    (_next_edge_check); the second set must
    exercise every LINE_WAIT path but the completion on a low filtered line,
    which the stop-pulse streams place, the third every release case of
    the lock, the fourth every disabled kind."""
    import random
    from collections import Counter
    from model.ot_types import ChCfg, baud_inc_for
    rng = random.Random("rx-model-self-check")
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
    _self_check.stop_pulse_cover = _stop_pulse_check()
    _self_check.back_to_back_cover = _back_to_back_check()
    _self_check.next_edge_cover = _next_edge_check()
    _clear_check()
    _self_check.clear_cover = _clear_check.cover
    _self_check.start_estimate_cover = _start_estimate_check()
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
    print(f"rx_model self-check: {_self_check()} random channel streams agree (adoptions: "
          f"{_self_check.adopt_cover}), and the LINE_WAIT streams: "
          f"{_self_check.line_wait_cover}, the start-edge streams: "
          f"{_self_check.start_edge_cover}, the ts_clear streams: {_self_check.clear_cover}, "
          f"the start-estimate streams: {_self_check.start_estimate_cover}, the "
          f"disabled-edge streams: {_self_check.disabled_edge_cover}, the stop-pulse "
          f"streams: {_self_check.stop_pulse_cover}, the back-to-back pulse streams: "
          f"{_self_check.back_to_back_cover}, and the next-edge streams: "
          f"{_self_check.next_edge_cover}")
