"""Unit test of ot_uart_rx against the receiver model (spec 4.3 to 4.5): tick_i,
line_i, sync_i, ts_i, ts_clear_i, cfg_i, hit_i, capture_i, adopt_i,
low_long_i and frame_ready_i driven per cycle, every output (idle_o,
inflight_o and filt_set_o included) compared with the model in every cycle.
line_i is the glitch filter's output for sync_i with filt_set_o fed back to
its set input, as the channel wires them (the model runs both). low_long_i
is, at OVERSAMPLE 8, the low-run measure of spec 4.6 on sync_i, tick_i and
the phase of an accumulator whose carries are the ticks driven (the
stimulus's own at a constant increment, or one fitted to a stimulus whose
ticks come at random spacings), computed by the test and given to the model
as its input; at 16 it is 0, as the channel ties it. Each test's docstring
names its cover points.
"""
BUILD = {
    "toplevel": "ot_uart_rx",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_uart_rx.sv"],
    "variants": [
        {"name": "os16", "parameters": {"OVERSAMPLE": 16}},
        {"name": "os8", "parameters": {"OVERSAMPLE": 8}},
    ],
    "timeout_s": 240,
}

import ast
import math
import os
import random
from bisect import bisect_left

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.ot_types import ChCfg, Frame, PAR_EVEN, PAR_NONE, PAR_ODD, TS_SYNC_LATENCY, TS_W
from model.rx_model import (BREAK_WAIT, DATA, HUNT, LINE_WAIT, PARITY, START, STOP1,
                            STOP2, FrameRegister, Levels, PhaseAccumulator, UartRxModel,
                            glitch_filter_run, inflight_cycles, normalize, ts_clear_window)

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
OS = PARAMS.get("OVERSAMPLE", 16)
RESET_CYCLES = 4
# ts_i counts from just below the 40-bit wrap so that latched values wrap.
TS_BASE = (1 << TS_W) - 30_000
READY_DELAY_MAX = 8


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def ts_of(cycle):
    return (TS_BASE + cycle) % (1 << TS_W)


def parity_bit(data, parity):
    ones = bin(data).count("1")
    return ones % 2 if parity == PAR_EVEN else 1 - ones % 2


# Width of the accumulator fitted to ticks at random spacings (spec 3's
# default ACC_W).
FIT_ACC_W = 24


def fitted_increments(ticks, end, acc_w=FIT_ACC_W):
    """Per cycle below ``end``, the increment whose addition gave that
    cycle's phase, of an accumulator of ``acc_w`` bits that starts from its
    reset value 0 (spec 3) and carries exactly in the cycles of ``ticks``:
    between two ticks g cycles apart it adds the least increment that
    carries on the g-th addition, ceil((2^acc_w - phase) / g), so that it
    does not carry before (no more ticks after the last). An increment that
    changes at every tick: spec 4.6 measures a run across such changes with
    the mixed increments. A tick in every cycle needs the whole modulus."""
    modulus = 1 << acc_w
    incs = [0] * end
    phase, last = 0, -1
    for tick in sorted(t for t in ticks if t < end):
        gap = tick - last
        inc = -(-(modulus - phase) // gap)
        assert phase + (gap - 1) * inc < modulus <= phase + gap * inc
        incs[last + 1:tick + 1] = [inc] * gap
        phase, last = phase + gap * inc - modulus, tick
    if last + 1 < end:
        incs[last + 1:] = [(modulus - 1 - phase) // (end - last)] * (end - last - 1)
    return acc_w, incs


def low_long_levels(stim, sync, end):
    """low_long_i per cycle below ``end`` as the channel's low-run measure
    gives it (spec 4.6), from the clock samples ``sync`` (sync_i per cycle;
    1 before cycle 0, the synchronizer's reset level) and the stimulus's
    accumulator increments: in a cycle n with sync 0, n0 the first cycle of
    its run, long when the increments added from n0 to n, (n - n0) x inc at
    a constant increment, reach 2^(ACC_W+1). 0 in every cycle at OVERSAMPLE
    16, where the channel has no measure."""
    if OS != 8:
        return [0] * end
    acc_w, incs = stim.phase_increments(end)
    two_periods = 1 << (acc_w + 1)
    constant = len(set(incs)) <= 1
    out, n0, added = [], None, 0
    for n in range(end):
        if sync[n]:
            n0 = None
            out.append(0)
            continue
        if n0 is None:
            n0, added = n, 0
        else:
            added += incs[n]
        span = (n - n0) * incs[0] if constant else added
        out.append(int(span >= two_periods))
    return out


def level_transitions(levels):
    """(cycle, level) changes of a per-cycle list that is 0 before cycle 0."""
    return normalize([(cycle, level) for cycle, level in enumerate(levels)], 0)


class Stimulus:
    """Builds sync_i bit by bit in units of ticks; each level change lands at a
    random cycle after the previous tick, so every bit holds an exact number
    of tick samples. line_i is the glitch filter's answer to sync_i with the
    receiver's sets (filt_set_o, spec 4.2 "Set") fed back, as in the
    channel: the model runs the filter and the receiver together."""

    def __init__(self, rng, tick_gap_max=1):
        self.rng = rng
        self.tick_gap_max = tick_gap_max
        self.ticks = []
        self.position = 0           # index of the next tick to be covered
        self.level = 1
        self.sync = []
        self.cfg = ChCfg(enable=1)
        self.cfg_schedule = [(-1, self.cfg)]
        self.intended = []          # (data, kind) per frame meant to be received
        self.start_edges = []       # per intended frame: cycle sync_i fell for its start
        self.adopts = set()         # cycles with adopt_i high (a changing adoption)
        self.capture = None         # capture_i per cycle (None: 0)

    def _tick(self, index):
        while len(self.ticks) <= index:
            last = self.ticks[-1] if self.ticks else 4
            self.ticks.append(last + self.rng.randint(1, self.tick_gap_max))
        return self.ticks[index]

    def now(self):
        """The first cycle after the last covered tick."""
        return self._tick(self.position - 1) + 1 if self.position else 0

    def hold(self, level, count, at=None):
        """sync_i at ``level`` for the next ``count`` tick samples; a change
        lands in cycle ``at`` (after the last covered tick, at or before the
        next) or in a random one there."""
        if count <= 0:
            return
        if level != self.level:
            low = self._tick(self.position - 1) + 1 if self.position else 0
            high = self._tick(self.position)
            if at is None:
                at = self.rng.randint(low, high)
            assert low <= at <= high, f"change in cycle {at} outside {low}..{high}"
            self.sync.append((at, level))
            self.level = level
        self.position += count
        self._tick(self.position)

    def hold_passing(self, level, count, latest=False):
        """sync_i at ``level`` (a change) for the next ``count`` tick samples
        and on a clock before the first of them (the one right before it with
        ``latest``, else a random one after the previous tick): three tick
        samples and one clock more is a level the glitch filter passes, on
        its third tick (spec 4.2). Where no clock before the next tick is
        free (after the previous tick and after the last change of sync_i),
        the next tick and those after it move one clock later."""
        assert level != self.level and self.position
        low = self._tick(self.position - 1) + 1
        if self.sync:
            low = max(low, self.sync[-1][0] + 1)
        if self._tick(self.position) - low < 1:
            self.ticks[self.position:] = [tick + 1 for tick in self.ticks[self.position:]]
        first = self._tick(self.position)
        self.sync.append((first - 1 if latest else self.rng.randint(low, first - 1), level))
        self.level = level
        self.position += count
        self._tick(self.position)

    def sub_tick_pulse(self, level=0):
        """A pulse to ``level`` between two ticks: never sampled by the filter,
        but an edge of sync_i (a falling one the edge register may take)."""
        low = self._tick(self.position - 1) + 1 if self.position else 0
        high = self._tick(self.position)
        if self.level != level and high - low >= 2:
            start = self.rng.randint(low, high - 2)
            self.sync += [(start, level), (start + 1, 1 - level)]

    def phase_increments(self, end):
        """(ACC_W, increments per cycle) of an accumulator whose carries are
        the ticks below ``end`` (low_long_levels): these ticks come at
        random spacings, so one fitted to them."""
        return fitted_increments(self.ticks, end)

    def set_cfg(self, **changes):
        cfg = ChCfg(**{**self.cfg.__dict__, **changes})
        self.cfg = cfg
        self.cfg_schedule.append((self.now(), cfg))

    def frame(self, data, kind="ok", bit_ticks=None, glitches=(), start_at=None):
        """One frame under the current cfg. kind: ok, parity (wrong parity bit),
        stop1 / stop2 (that stop bit low at its sample, high again before the
        bit ends), stop1_full / stop2_full (that stop bit low for its whole
        length; with stop1_full the second stop bit is high), break (all low,
        stop low). glitches: (bit position, offset ticks, length ticks)
        inverted pulses. start_at: the cycle in which sync_i falls for the
        start bit (after the last covered tick, at or before the next; else a
        random one)."""
        cfg = self.cfg
        bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
        if cfg.parity != PAR_NONE:
            bit = parity_bit(data, cfg.parity)
            bits.append(bit ^ (kind == "parity"))
        bits.append(0 if kind in ("stop1", "stop1_full", "break") else 1)
        if cfg.two_stop:
            bits.append(0 if kind in ("stop2", "stop2_full") else 1)
        if kind == "break":
            bits = [0] * len(bits)
        lengths = bit_ticks or [OS] * len(bits)
        glitch_at = {position: (offset, length) for position, offset, length in glitches}
        assert start_at is None or (0 not in glitch_at and self.level == 1)
        # "stop1" and "stop2" keep the line low only past the sample, so the
        # receiver leaves LINE_WAIT inside the stop bit; the _full kinds make
        # it wait there until the next bit (spec 4.3).
        short_low = {"stop1": 1 + cfg.data_bits + (cfg.parity != PAR_NONE),
                     "stop2": len(bits) - 1}.get(kind if cfg.two_stop or kind == "stop1" else "")
        before = len(self.sync)
        for position, (bit, length) in enumerate(zip(bits, lengths)):
            if position == 1:
                # The start bit's own falling edge, if the line was high before
                # it and no glitch moved it: the frame's timestamp (spec 4.4).
                falls = [cycle for cycle, level in self.sync[before:] if level == 0]
                self.start_edges.append(falls[0] if falls and 0 not in glitch_at else None)
            if position == short_low:
                self.hold(0, OS // 2 + 2)
                self.hold(1, length - OS // 2 - 2)
            elif position in glitch_at:
                offset, pulse = glitch_at[position]
                self.hold(bit, offset)
                self.hold(1 - bit, pulse)
                self.hold(bit, length - offset - pulse)
            else:
                self.hold(bit, length, start_at if position == 0 else None)
        self.intended.append((data if kind != "break" else 0, kind))

    def idle(self, count):
        self.hold(1, count)

    def build(self, rng_hit, clears=(), arms=(), force_ready=None):
        """Model run over the whole stimulus; ``clears``: single cycles with
        ts_clear_i high; ``arms``: arm_start cycles, each driving ts_clear_i
        for its three-cycle window as the controller does (spec 4.4);
        ``force_ready``: {cycle: frame_ready_i} overriding the random
        handshake in cycles where a frame is offered."""
        clears = sorted(set(clears) | set(ts_clear_window(arms)))
        end = self._tick(self.position) + 4 * OS + 10
        hits = [rng_hit.getrandbits(1) for _ in range(end + 1)]
        for _ in range(20):
            sync_levels = Levels(self.sync)
            low_long = low_long_levels(self, [sync_levels.at(c) for c in range(end)], end)
            model = UartRxModel(OS)
            frames = model.run(self.ticks, None, self.sync, self.cfg_schedule, end,
                               ts_of=ts_of, hit_at=lambda c: hits[c], ts_clear_cycles=clears,
                               adopt_cycles=self.adopts, capture_at=self.capture,
                               low_long=level_transitions(low_long))
            if model.engine.state_at(end - 1) == HUNT:
                break
            # A frame still in flight at the end (a misaligned start in the
            # idle tail): run on until it completes, so that every event of it
            # is in the expectation.
            self.idle(4 * OS)
            end = self._tick(self.position) + 4 * OS + 10
            hits += [rng_hit.getrandbits(1) for _ in range(end + 1 - len(hits))]
        else:
            raise AssertionError("the receiver never returns to HUNT")
        for cycle, _ in self.cfg_schedule[1:]:
            assert model.engine.state_at(cycle) == HUNT, \
                f"stimulus changes cfg_i in cycle {cycle}, outside HUNT"
        # Spec 4.2 "Set": at OVERSAMPLE 16 the receiver never sets the filter.
        assert OS == 8 or not model.set_cycles, f"16x set cycles {model.set_cycles}"
        return Expected(self, model, frames, model.line_transitions, hits, end, rng_hit, clears,
                        force_ready, low_long)


class Expected:
    """Per-cycle inputs and model outputs of one stimulus; ``line`` the
    filtered line (with the receiver's sets) and ``set_cycles`` the cycles
    with filt_set_o high."""

    def __init__(self, stim, model, frames, line, hits, end, rng, clears=(), force_ready=None,
                 low_long=None):
        self.end = end
        self.frames = frames
        self.low_long = low_long or [0] * end
        self.dropped = model.dropped
        self.false_starts = model.false_starts
        # the 8x long starts (cycle, lbase, state entered), those that keep
        # the start edge in reserve (cycle, the cycle that ended the
        # reserve, how), the cycles refusing one, and the deferrals
        self.long_starts = list(model.long_starts)
        self.long_alts = list(model.long_alts)
        self.long_refused = list(model.long_refused)
        self.defers = list(model.defers)
        self.set_cycles = list(model.set_cycles)
        sets = set(self.set_cycles)
        self.filt_set = [int(c in sets) for c in range(end)]
        self.placements = {}        # spec_placement's results by start edge
        clear_set = set(clears)
        self.clear = [int(c in clear_set) for c in range(end)]
        tick_set = set(stim.ticks)
        self.tick = [int(c in tick_set) for c in range(end)]
        sync_levels, line_levels = Levels(stim.sync), Levels(line)
        self.sync = [sync_levels.at(c) for c in range(end)]
        self.line = [line_levels.at(c) for c in range(end)]
        self.hit = hits[:end]
        self.adopt = [int(c in stim.adopts) for c in range(end)]
        self.capture = [int(bool(stim.capture(c))) if stim.capture else 0 for c in range(end)]
        self.cfg_at = {max(c, 0): cfg.pack() for c, cfg in stim.cfg_schedule}
        self.idle = [int(model.idle_at(c)) for c in range(end)]
        self.line_wait_entries = [c for c, state in model.engine.state_changes if state == LINE_WAIT]
        self.state_at = model.engine.state_at
        # A frame dropped across an arm keeps the events raised before the clear.
        followed = frames + model.dropped
        self.strobe = {f.strobe_cycle: f for f in followed if f.strobe_cycle >= 0}
        self.done = {f.done_cycle: f for f in frames}
        self.data_done = {f.data_done_cycle: f for f in followed if f.data_done_cycle >= 0}
        # The packer's ready: random while nothing is offered, and for an
        # offered frame low for a random delay, then high (within the spec:
        # always before the next frame completes). A frame still offered in
        # a ts_clear cycle without ready is discarded (spec 4.4).
        force_ready = force_ready or {}
        self.ready, self.valid, self.shown = [], [], []
        register = FrameRegister(clears)
        wait = 0
        for cycle in range(end):
            if register.frame is not None:
                ready = force_ready.get(cycle, int(wait <= 0))
                wait -= 1
            else:
                ready = rng.getrandbits(1)
            done = self.done.get(cycle)
            valid, shown = register.step(cycle, ready, done)
            if done is not None:
                wait = rng.randint(0, READY_DELAY_MAX)
            self.ready.append(ready)
            self.valid.append(valid)
            self.shown.append(shown)
        self.taken = [frame for _, frame in register.taken]
        self.discarded = [frame for _, frame in register.discarded]
        inflight, _ = inflight_cycles(frames, register, model.dropped)
        self.inflight = [int(c in inflight) for c in range(end)]


def frame_of(frame):
    return Frame(ts=frame.ts, data=frame.data, parity_err=frame.parity_err,
                 framing_err=frame.framing_err, brk=frame.brk, trigger=frame.trigger,
                 gap=frame.gap, capt=frame.capt)


async def start(dut):
    """Inputs defined and reset held before the clock starts."""
    dut.rst_ni.value = 0
    set_idle_inputs(dut)
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
    await release(dut)


def set_idle_inputs(dut):
    dut.tick_i.value = 0
    dut.line_i.value = 1
    dut.sync_i.value = 1
    dut.ts_i.value = ts_of(-1)
    dut.ts_clear_i.value = 0
    dut.cfg_i.value = ChCfg(enable=1).pack()
    dut.hit_i.value = 0
    dut.capture_i.value = 0
    dut.adopt_i.value = 0
    dut.low_long_i.value = 0
    dut.frame_ready_i.value = 0


async def release(dut):
    """Reset for RESET_CYCLES edges with idle inputs, released at a falling
    edge; the next rising edge is edge 0 and the model starts there."""
    dut.rst_ni.value = 0
    set_idle_inputs(dut)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    check_reset_outputs(dut, "in reset")
    dut.rst_ni.value = 1


def check_reset_outputs(dut, label):
    for name in ("frame_valid_o", "strobe_o", "done_o", "data_done_o"):
        assert read_int(getattr(dut, name)) == 0, f"{label}: {name} not 0"
    assert read_int(dut.idle_o) == 1, f"{label}: idle_o not 1 with an idle line"


async def drive(dut, exp, label, stop_at=None, seen=None, rec=None):
    """Drive each cycle's inputs right after its rising edge, then compare every
    output (filt_set_o included) with the model once the cycle has settled;
    returns the number of frames the packer took. ``seen``: a dict that
    collects the cycles with strobe_o, framing_o, brk_o and done_o high.
    ``rec``: a DutRecord that records what the DUT gives and collects every
    output that differs from the model in a cycle instead of stopping there
    (drive_recorded)."""
    end = exp.end if stop_at is None else stop_at
    prev = {}
    counts = {"frames": 0}

    def put(name, value):
        if prev.get(name) != value:
            getattr(dut, name).value = value
            prev[name] = value

    def differs(cycle, name, got, want, show=str):
        if got != want:
            what = f"{name} {show(got)}, model {show(want)}"
            assert rec is not None, f"{label}: cycle {cycle}: {what}"
            rec.mismatches.append((cycle, what))

    for cycle in range(end):
        await RisingEdge(dut.clk_i)
        put("tick_i", exp.tick[cycle])
        put("line_i", exp.line[cycle])
        put("sync_i", exp.sync[cycle])
        put("hit_i", exp.hit[cycle])
        put("adopt_i", exp.adopt[cycle])
        put("low_long_i", exp.low_long[cycle])
        put("capture_i", exp.capture[cycle])
        put("frame_ready_i", exp.ready[cycle])
        put("ts_clear_i", exp.clear[cycle])
        dut.ts_i.value = ts_of(cycle)
        if cycle in exp.cfg_at:
            put("cfg_i", exp.cfg_at[cycle])
        await ReadOnly()
        differs(cycle, "filt_set_o", read_int(dut.filt_set_o), exp.filt_set[cycle])
        idle = read_int(dut.idle_o)
        if rec is not None:
            rec.idle.append(idle)
        differs(cycle, "idle_o", idle, exp.idle[cycle])
        differs(cycle, "inflight_o", read_int(dut.inflight_o), exp.inflight[cycle])
        strobe, frame = read_int(dut.strobe_o), exp.strobe.get(cycle)
        differs(cycle, "strobe_o", strobe, int(frame is not None))
        if strobe and frame is not None:
            differs(cycle, "strobe par/framing/brk",
                    (read_int(dut.par_err_o), read_int(dut.framing_o), read_int(dut.brk_o)),
                    (frame.parity_err, frame.stop1_err, frame.brk))
        done, frame = read_int(dut.done_o), exp.done.get(cycle)
        if seen is not None:
            for name, value in (("strobe", strobe), ("framing", read_int(dut.framing_o)),
                                ("brk", read_int(dut.brk_o)), ("done", done)):
                if value:
                    seen.setdefault(name, []).append(cycle)
        differs(cycle, "done_o", done, int(frame is not None))
        if done and rec is not None:
            rec.done.append(cycle)
        if done and frame is not None:
            differs(cycle, "done_good_o", read_int(dut.done_good_o), frame.good)
        data_done, frame = read_int(dut.data_done_o), exp.data_done.get(cycle)
        differs(cycle, "data_done_o", data_done, int(frame is not None))
        if data_done and frame is not None:
            differs(cycle, "data_o", read_int(dut.data_o), frame.data, show=hex)
        valid = read_int(dut.frame_valid_o)
        differs(cycle, "frame_valid_o", valid, exp.valid[cycle])
        if valid:
            got = Frame.unpack(read_int(dut.frame_o))
            if exp.valid[cycle]:
                differs(cycle, "frame_o", got, frame_of(exp.shown[cycle]))
            if exp.ready[cycle]:
                counts["frames"] += 1
                if rec is not None:
                    rec.frames.append(got)
    await FallingEdge(dut.clk_i)
    return counts["frames"]


def check_intended(dut, exp, stim, label, dropped=()):
    """The frames the stimulus meant to send arrive as sent (independent of the
    model): one record per frame, its data, the one error that was injected,
    and the timestamp of its own start edge on sync_i. ``dropped``: indices
    of sent frames that straddle a ts_clear and must give nothing."""
    sent = [(index, item, edge) for index, (item, edge) in
            enumerate(zip(stim.intended, stim.start_edges)) if index not in dropped]
    assert len(exp.frames) == len(sent), \
        f"{label}: {len(exp.frames)} frames, {len(sent)} sent (and not dropped)"
    for frame, (index, (data, kind), edge) in zip(exp.frames, sent):
        flags = (frame.parity_err, frame.framing_err, frame.brk)
        want = {"ok": (0, 0, 0), "parity": (1, 0, 0), "stop1": (0, 1, 0),
                "stop2": (0, 1, 0), "stop1_full": (0, 1, 0), "stop2_full": (0, 1, 0),
                "break": (0, 0, 1)}[kind]
        assert frame.data == data and flags == want, \
            f"{label}: frame {index} ({kind}) data {frame.data:#x} flags {flags}, sent {data:#x}"
        if edge is not None:
            assert frame.ts == ts_of(edge), (
                f"{label}: frame {index} ({kind}) ts {frame.ts:#x}, its start edge in cycle "
                f"{edge} has ts {ts_of(edge):#x}")


async def run_case(dut, stim, label, seed, check_sent=True):
    exp = stim.build(random.Random(f"{seed}-handshake"))
    if check_sent:
        check_intended(dut, exp, stim, label)
    taken = await drive(dut, exp, label)
    assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
    await release(dut)
    return exp


ALL_FORMATS = [(bits, parity, two_stop) for bits in range(5, 10)
               for parity in (PAR_NONE, PAR_EVEN, PAR_ODD) for two_stop in (0, 1)]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def all_formats(dut):
    """cp_rx_all_formats: 5..9 data bits x none/even/odd x 1/2 stop bits, with
    ticks every cycle and with random 1..3-cycle tick spacing; data and flags
    checked against the byte sent as well as against the model."""
    rng = random.Random("uart-rx-all-formats")
    await start(dut)
    for tick_gap in (1, 3):
        stim = Stimulus(rng, tick_gap)
        stim.idle(3 * OS)
        for bits, parity, two_stop in ALL_FORMATS:
            stim.set_cfg(data_bits=bits, parity=parity, two_stop=two_stop)
            values = [0x1FF & ((1 << bits) - 1), 0x155 & ((1 << bits) - 1),
                      rng.getrandbits(bits) | 1]
            for value in values:
                stim.frame(value)
                stim.idle(rng.choice([0, 1, OS // 2, 2 * OS]))
            stim.idle(OS)
        await run_case(dut, stim, f"all formats, tick gap {tick_gap}", "fmt")
    dut._log.info("cover: cp_rx_all_formats (%d formats)", len(ALL_FORMATS))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def errors_and_false_starts(dut):
    """cp_rx_parity_err, cp_rx_framing_err (first and second stop bit) and
    cp_rx_false_start: filtered start pulses shorter than half a bit are
    dropped without a record; sub-tick pulses never reach the receiver."""
    rng = random.Random("uart-rx-errors")
    await start(dut)
    stim = Stimulus(rng, 2)
    stim.idle(2 * OS)
    for parity in (PAR_EVEN, PAR_ODD):
        for two_stop in (0, 1):
            stim.set_cfg(data_bits=8, parity=parity, two_stop=two_stop)
            for kind in ("parity", "ok", "stop1", "ok", "stop1_full", "ok") + (
                    ("stop2", "ok", "stop2_full", "ok") if two_stop else ()):
                stim.frame(rng.getrandbits(8) | 0x10, kind)
                stim.idle(2 * OS)
    stim.set_cfg(data_bits=7, parity=PAR_NONE, two_stop=0)
    false_pulses = 0
    for width in range(3, OS // 2):
        # A low pulse that the filter passes (its tick samples and the clock
        # before the first) but that is high again at the re-qualification
        # sample (filter delay is the same on both edges).
        stim.hold_passing(0, width)
        stim.idle(2 * OS)
        stim.sub_tick_pulse()
        stim.idle(OS)
        false_pulses += width < OS // 2
    stim.frame(0x5A)
    stim.idle(2 * OS)
    exp = await run_case(dut, stim, "errors and false starts", "err")
    kinds = [kind for _, kind in stim.intended]
    assert len(exp.false_starts) >= false_pulses, f"{len(exp.false_starts)} false starts"
    dut._log.info("cover: cp_rx_parity_err (%d)", kinds.count("parity"))
    dut._log.info("cover: cp_rx_framing_err first stop (%d), second stop (%d)",
                  kinds.count("stop1") + kinds.count("stop1_full"),
                  kinds.count("stop2") + kinds.count("stop2_full"))
    dut._log.info("cover: cp_rx_false_start (%d dropped, no record)", len(exp.false_starts))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def breaks(dut):
    """cp_rx_break: a one-frame break and a long break (five frame times) each
    give exactly one break record; a high pulse shorter than a bit time inside
    the long break gives none; the next frame after a bit time of idle line is
    received. Both parity and stop settings."""
    rng = random.Random("uart-rx-breaks")
    await start(dut)
    stim = Stimulus(rng, 2)
    stim.idle(2 * OS)
    for parity, two_stop in ((PAR_NONE, 0), (PAR_EVEN, 1), (PAR_ODD, 0)):
        stim.set_cfg(data_bits=8, parity=parity, two_stop=two_stop)
        stim.frame(0, "break")
        stim.idle(OS + 2)
        stim.frame(0xA5)
        stim.idle(OS)
        stim.frame(0, "break")
        stim.hold(0, 5 * 12 * OS)
        stim.idle(OS - 3)            # not a full bit time high: still in the break
        stim.hold(0, 3 * OS)
        stim.idle(OS + 4)
        stim.frame(0x3C)
        stim.idle(2 * OS)
        if parity != PAR_NONE:
            # Zero data with its stop bit high is a data frame, not a break.
            stim.frame(0)
            stim.idle(2 * OS)
    exp = await run_case(dut, stim, "breaks", "brk")
    assert sum(f.brk for f in exp.frames) == 6
    dut._log.info("cover: cp_rx_break (one-frame and long breaks, one record each)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def idle_gap(dut):
    """cp_rx_gap: idle_gap 1, 2 and 5 bit times; idle stretches well below,
    around and well above the threshold; gap never set with idle_gap 0."""
    rng = random.Random("uart-rx-idle-gap")
    await start(dut)
    stim = Stimulus(rng, 2)
    stim.idle(3 * OS)
    sent = []
    for gap_bits in (0, 1, 2, 5):
        stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=gap_bits % 2, idle_gap=gap_bits)
        for idle_ticks in (0, OS // 2, gap_bits * OS - OS // 2 - 4, gap_bits * OS - OS // 2,
                           gap_bits * OS - OS // 2 + 4, gap_bits * OS + 3 * OS, 300 * OS):
            stim.idle(max(idle_ticks, 0))
            stim.frame(rng.getrandbits(8))
            sent.append((gap_bits, max(idle_ticks, 0)))
    stim.idle(2 * OS)
    exp = await run_case(dut, stim, "idle gap", "gap")
    # Independent of the model: counting starts at the return to HUNT, half a
    # stop bit before the line's idle stretch, so an idle stretch of
    # idle_gap bit times always sets gap and one of half a bit less never
    # reaches it (the first frame follows the reset idle time).
    for frame, (gap_bits, idle_ticks) in list(zip(exp.frames, sent))[1:]:
        if gap_bits == 0:
            assert not frame.gap
        elif idle_ticks >= gap_bits * OS:
            assert frame.gap, f"gap not set after {idle_ticks} idle ticks (idle_gap {gap_bits})"
        elif idle_ticks + OS // 2 + 3 < gap_bits * OS - 2:
            assert not frame.gap, f"gap set after {idle_ticks} idle ticks (idle_gap {gap_bits})"
    set_count = sum(f.gap for f in exp.frames)
    assert 0 < set_count < len(exp.frames)
    dut._log.info("cover: cp_rx_gap (set %d, not set %d)", set_count, len(exp.frames) - set_count)


# Resynchronization cases: (ticks the bad stop bit stays low beyond its bit
# time, high pulses inside that low stretch, ticks of high line before the
# good frame). A pulse is a number of tick samples (1 or 2: the filter
# removes it) or "sub" (between two ticks, never sampled). The high line
# before the good frame also holds on a clock before its first tick sample:
# three samples and that clock is the shortest high stretch the filter
# passes.
RESYNC_CASES = [
    (0, (), OS),
    (OS // 2, (), 3),
    (3 * OS, (), 4),
    (OS, (1,), OS // 2),
    (OS, (2, 2), 3),
    (2 * OS, ("sub", 2, "sub", 1), OS),
    (5 * OS, (2,), 2 * OS),
]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def framing_resync(dut):
    """cp_rx_framing_resync: a frame whose single stop bit, or whose second
    stop bit, stays low for its whole bit time and longer gives exactly one
    record, with framing_err; the receiver waits in LINE_WAIT until the
    filtered line is high, and the good frame after it is received with the
    timestamp of its own start edge (also when that edge comes while the
    receiver is still in LINE_WAIT). High pulses that the filter removes
    (one or two tick samples, or between two ticks) leave the receiver in
    LINE_WAIT: one LINE_WAIT entry per bad frame, and no other record."""
    rng = random.Random("uart-rx-framing-resync")
    await start(dut)
    resyncs = 0
    for tick_gap in (1, 3):
        stim = Stimulus(rng, tick_gap)
        stim.idle(2 * OS)
        bad_frames = 0
        for parity in (PAR_NONE, PAR_EVEN, PAR_ODD):
            for two_stop, kind in ((0, "stop1_full"), (1, "stop2_full")):
                stim.set_cfg(data_bits=rng.choice([7, 8, 9]), parity=parity, two_stop=two_stop)
                for extra, pulses, high in RESYNC_CASES:
                    # Nonzero data: a low first stop bit after zero data is a break.
                    stim.frame(rng.getrandbits(stim.cfg.data_bits) | 1, kind)
                    bad_frames += 1
                    stim.hold(0, extra)
                    for pulse in pulses:
                        if pulse == "sub":
                            stim.sub_tick_pulse(level=1)
                        else:
                            stim.hold(1, pulse)
                        # Low long enough for the filter count to return to 0.
                        stim.hold(0, 4)
                    stim.hold_passing(1, high)
                    stim.frame(rng.getrandbits(stim.cfg.data_bits))
                    stim.idle(rng.choice([0, 3, OS]))
                stim.idle(OS)
        label = f"framing resync, tick gap {tick_gap}"
        exp = await run_case(dut, stim, label, f"resync-{tick_gap}")
        assert len(exp.line_wait_entries) == bad_frames, (
            f"{label}: model entered LINE_WAIT {len(exp.line_wait_entries)} times for "
            f"{bad_frames} frames with a low last stop bit")
        # A start edge right after the third high sample comes while the
        # receiver is still in LINE_WAIT, whose edge register must take it.
        early = [edge for edge in stim.start_edges
                 if edge is not None and exp.state_at(edge) == LINE_WAIT]
        dut._log.info("%s: %d start edges in LINE_WAIT", label, len(early))
        assert tick_gap != 1 or early, f"{label}: no start edge came in LINE_WAIT"
        resyncs += bad_frames
    dut._log.info("cover: cp_rx_framing_resync (%d frames with a low last stop bit, each one "
                  "record, the next frame on its own start edge)", resyncs)


def random_stimulus(rng, frames, tick_gap_max):
    """Random formats, data, bit lengths of OS-2..OS+2 ticks, sampled glitches
    of one to four ticks, injected errors and idle times; compared with the
    model only."""
    stim = Stimulus(rng, tick_gap_max)
    stim.idle(rng.randint(0, 3 * OS))
    for _ in range(frames):
        if rng.random() < 0.2:
            # cfg_i is the active copy, which changes only at an idle point:
            # a long idle line first lets any misaligned frame finish.
            stim.idle(14 * OS)
            stim.set_cfg(data_bits=rng.randint(5, 9), parity=rng.choice([0, 1, 2]),
                         two_stop=rng.randint(0, 1), idle_gap=rng.choice([0, 1, 3]))
        cfg = stim.cfg
        length = 2 + cfg.data_bits + (cfg.parity != PAR_NONE) + cfg.two_stop
        lengths = [OS + rng.choice([0, 0, 0, -1, 1, -2, 2]) for _ in range(length)]
        glitches = []
        if rng.random() < 0.3:
            glitches.append((rng.randrange(length), rng.randint(1, 5), rng.randint(1, 4)))
        kind = rng.choice(["ok"] * 6 + ["parity", "stop1", "stop2", "stop1_full",
                                        "stop2_full", "break"])
        stim.frame(rng.getrandbits(cfg.data_bits), kind, lengths, glitches)
        stim.idle(rng.choice([0, 0, 1, 3, OS // 2, OS, 2 * OS, 5 * OS]))
        if rng.random() < 0.2:
            stim.hold(0, rng.randint(1, OS))
            stim.idle(rng.randint(0, 2 * OS))
        if rng.random() < 0.2:
            stim.sub_tick_pulse()
    stim.idle(2 * OS)
    return stim


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def random_frames_and_reset(dut):
    """Random stream against the model in every cycle, with resets in
    operation in the middle of frames (cp_reset_in_operation)."""
    rng = random.Random("uart-rx-random")
    await start(dut)
    for segment in range(10):
        stim = random_stimulus(rng, 50, rng.choice([1, 2, 4]))
        exp = stim.build(random.Random(f"uart-rx-random-{segment}-handshake"))
        label = f"random segment {segment}"
        if segment % 2 == 0 and exp.frames:
            # Reset in the middle of a frame: between its start and its strobe.
            victim = exp.frames[len(exp.frames) // 2]
            stop_at = rng.randint(victim.start_cycle + 1, victim.strobe_cycle)
            await drive(dut, exp, label, stop_at)
            await Timer(rng.randint(1, 15), unit="ns")
            dut.rst_ni.value = 0
            await Timer(1, unit="ns")
            check_reset_outputs_async(dut, label)
            dut._log.info("%s: reset in operation at cycle %d (frame started in %d)",
                          label, stop_at, victim.start_cycle)
            dut._log.info("cover: cp_reset_in_operation")
        else:
            taken = await drive(dut, exp, label)
            assert taken == len(exp.taken) == len(exp.frames)
            dut._log.info("%s: %d frames, %d false starts match the model",
                          label, len(exp.frames), len(exp.false_starts))
        await release(dut)


def check_reset_outputs_async(dut, label):
    """Right after rst_ni falls, with inputs still mid-frame."""
    for name in ("frame_valid_o", "data_done_o", "strobe_o", "done_o"):
        assert read_int(getattr(dut, name)) == 0, f"{label}: {name} not 0 in reset"


# Frames across an arm (spec 4.4): one arm per case, driving ts_clear_i for the
# arm cycle and the two after it as the controller does, each case a frame of
# its own with idle line around it, so that the cases do not interact. Each
# entry: (case name, frame kind, two_stop, outcome). Outcomes: "dropped" (no
# data_done/strobe/done from the window on), "discarded" (completed before the
# window, still in the frame register and not taken in it), "kept". Where the
# arm goes is found from a run without clears, because the receiver's path on
# the line does not depend on them. edge = the cycle that loads the frame's
# start edge (sync_i low, sync_prev high).
ARM_CASES = [
    ("mid_data", "ok", 0, "dropped"),
    ("hunt_to_start", "ok", 0, "dropped"),
    ("start_edge_load", "ok", 0, "dropped"),
    ("edge_in_second_window_cycle", "ok", 0, "dropped"),
    ("edge_in_last_window_cycle", "parity", 0, "dropped"),
    ("edge_right_after_window", "ok", 0, "kept"),
    ("between_edge_and_start", "parity", 0, "dropped"),
    ("strobe_and_done", "ok", 0, "dropped"),
    ("strobe_of_two_stop", "ok", 1, "dropped"),
    ("in_stop2", "ok", 1, "dropped"),
    ("done_of_two_stop", "stop2", 1, "dropped"),
    ("window_ends_at_done", "ok", 0, "dropped"),
    ("after_done_taken", "ok", 0, "kept"),
    ("in_line_wait", "stop1_full", 0, "kept"),
    ("in_break_wait", "break", 0, "kept"),
    ("stale_glitch_edge_then_new_edge", "ok", 0, "kept"),
    ("twice_in_frame", "stop1", 0, "dropped"),
]


def arm_cycles_for(name, rng, frame, edge, state_at, glitch_edge):
    """The case's arm cycles (first cycle of each window), from the frame of
    the run without clears and its start-edge load cycle."""
    if name == "mid_data":
        return [rng.randint(frame.start_cycle + 2, frame.data_done_cycle - 4)]
    if name == "hunt_to_start":
        return [frame.start_cycle]
    if name == "start_edge_load":
        assert state_at(edge) in (HUNT, LINE_WAIT)
        return [edge]
    if name == "edge_in_second_window_cycle":
        return [edge - 1]
    if name == "edge_in_last_window_cycle":
        return [edge - 2]
    if name == "edge_right_after_window":
        return [edge - 3]
    if name == "between_edge_and_start":
        return [rng.randint(edge + 1, frame.start_cycle - 1)]
    if name in ("strobe_and_done", "strobe_of_two_stop"):
        return [frame.strobe_cycle]
    if name == "in_stop2":
        return [rng.randint(frame.strobe_cycle + 1, frame.done_cycle - 1)]
    if name == "done_of_two_stop":
        return [frame.done_cycle]
    if name == "window_ends_at_done":
        return [frame.done_cycle - 2]
    if name.startswith("after_done"):
        return [frame.done_cycle + 1]
    if name == "in_line_wait":
        cycles = [c for c in range(frame.done_cycle + 1, frame.done_cycle + 4 * OS * 4)
                  if state_at(c) == LINE_WAIT]
        assert cycles, "the low stop bit did not reach LINE_WAIT"
        return [rng.choice(cycles)]
    if name == "in_break_wait":
        cycles = [c for c in range(frame.done_cycle + 1, frame.done_cycle + 8 * OS * 4)
                  if state_at(c) == BREAK_WAIT]
        assert cycles, "the break did not reach BREAK_WAIT"
        return [rng.choice(cycles)]
    if name == "stale_glitch_edge_then_new_edge":
        # A sub-tick low pulse loaded the edge register in HUNT; the window
        # makes that value stale, the frame's own edge replaces it.
        assert glitch_edge is not None and glitch_edge < edge - 3
        return [rng.randint(glitch_edge, edge - 3)]
    if name == "twice_in_frame":
        return [frame.start_cycle + 1, rng.randint(frame.data_done_cycle, frame.done_cycle - 2)]
    raise ValueError(name)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def frames_across_arm(dut):
    """cp_arm_across_frame (receiver): an arm's three-cycle ts_clear_i window
    in the middle of a frame, at its HUNT->START cycle, with its start-edge
    load in the first, second or last window cycle, between that edge and
    the start, at its data_done, strobe or done cycle, in the second stop
    bit, ending at the done cycle, or twice in it: the frame is dropped whole
    from the window on (nothing more of data_done, strobe_o, done_o,
    frame_valid_o). A frame that completed the cycle before the window and is
    taken in the window's first cycle is handed over (the frame not taken
    has a test of its own, frame_register_discarded_in_window). A window ending the cycle before the start-edge load,
    in LINE_WAIT, in BREAK_WAIT, or after a stale glitch edge drops nothing.
    Outcomes fixed by the case list, checked against the model and, for the
    frames left, against the bytes sent; every output against the model in
    every cycle."""
    rng = random.Random("uart-rx-frames-across-arm")
    await start(dut)
    for tick_gap in (1, 3):
        stim = Stimulus(rng, tick_gap)
        stim.idle(3 * OS)
        glitch_edges = {}
        for index, (name, kind, two_stop, _) in enumerate(ARM_CASES):
            if stim.cfg.two_stop != two_stop:
                stim.set_cfg(data_bits=8, parity=PAR_EVEN if kind == "parity" else PAR_NONE,
                             two_stop=two_stop)
            elif (kind == "parity") != (stim.cfg.parity != PAR_NONE):
                stim.set_cfg(parity=PAR_EVEN if kind == "parity" else PAR_NONE)
            if name == "stale_glitch_edge_then_new_edge":
                # One low tick sample: the filter removes it, the edge
                # register takes its falling edge.
                before = len(stim.sync)
                stim.hold(0, 1)
                glitch_edges[index] = next(c for c, level in stim.sync[before:] if level == 0)
                stim.idle(OS)
            # Nonzero data: a low first stop bit after zero data is a break.
            stim.frame(rng.getrandbits(8) | 0x11 if kind != "break" else 0, kind)
            stim.idle(3 * OS)
        plain = stim.build(random.Random(f"arm-plain-{tick_gap}"))
        check_intended(dut, plain, stim, f"across arm, tick gap {tick_gap}, no clear")
        arms, want = [], {}
        force_ready = {}
        for index, (name, _, _, outcome) in enumerate(ARM_CASES):
            frame = plain.frames[index]
            # The edge register loads in the cycle sync_i is low after high.
            edge = stim.start_edges[index]
            assert edge is not None, f"{name}: no clean start edge"
            arms += arm_cycles_for(name, rng, frame, edge, plain.state_at,
                                   glitch_edges.get(index))
            want[index] = outcome
            # The handshake around the window is part of the case.
            if outcome == "kept":
                # Taken at once, so that the window never meets it in the register.
                force_ready[frame.done_cycle + 1] = 1
        label = f"across arm, tick gap {tick_gap}"
        exp = stim.build(random.Random(f"arm-{tick_gap}-handshake"), arms=arms,
                         force_ready=force_ready)
        starts = [f.start_cycle for f in plain.frames]
        got = {starts.index(f.start_cycle): "dropped" for f in exp.dropped}
        got.update({starts.index(f.start_cycle): "discarded" for f in exp.discarded})
        got.update({starts.index(f.start_cycle): "kept" for f in exp.taken})
        assert got == want, (
            f"{label}: model " + ", ".join(f"{ARM_CASES[i][0]} {got.get(i)}" for i in sorted(want)
                                           if got.get(i) != want[i]))
        dropped = {i for i, outcome in want.items() if outcome == "dropped"}
        check_intended(dut, exp, stim, label, dropped)
        by_name = {ARM_CASES[starts.index(f.start_cycle)][0]: f for f in exp.dropped}
        # Events raised before the window stay; from the window on nothing.
        assert by_name["mid_data"].data_done_cycle == -1
        assert by_name["in_stop2"].strobe_cycle >= 0 and by_name["in_stop2"].done_cycle == -1
        assert by_name["strobe_of_two_stop"].strobe_cycle == -1
        assert by_name["strobe_and_done"].data_done_cycle >= 0
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
        await release(dut)
        dut._log.info("%s: %d arms, %d frames dropped, %d discarded, %d kept, as the cases say",
                      label, len(arms), len(exp.dropped), len(exp.discarded), len(exp.taken))
    dut._log.info("cover: cp_arm_across_frame (receiver, %d cases)", len(ARM_CASES))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def start_edge_against_window(dut):
    """Review R2 at unit level: a frame whose start edge is first sampled low
    on rx_i (two cycles before sync_i shows it) two cycles before the arm,
    one cycle before it, in the arm cycle, one cycle after it or three
    cycles after it. In the new time base (ts 0 in the cycle after the arm)
    the record's timestamp would be -3, -2, -1, 0 and 2: only the last two
    frames are kept (spec 4.4), the others are dropped whole. One and two
    stop bits."""
    rng = random.Random("uart-rx-start-edge-against-window")
    await start(dut)
    leads = (-2, -1, 0, 1, 3)   # rx_i sample cycle minus the arm cycle
    for tick_gap in (1, 2):
        stim = Stimulus(rng, tick_gap)
        stim.idle(3 * OS)
        for two_stop in (0, 1):
            stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=two_stop)
            for _ in leads:
                stim.frame(rng.getrandbits(8) | 0x21)
                stim.idle(3 * OS)
        plain = stim.build(random.Random(f"r2-plain-{tick_gap}"))
        arms, want_kept = [], []
        for index, frame in enumerate(plain.frames):
            lead = leads[index % len(leads)]
            sync_fall = stim.start_edges[index]
            rx_sample = sync_fall - TS_SYNC_LATENCY      # rx_i first sampled low at its end
            arm = rx_sample - lead
            arms.append(arm)
            # Record timestamp in the new base: ts counts 0 from arm + 1.
            record_ts = rx_sample - (arm + 1)
            want_kept.append(record_ts >= 0)
        label = f"start edge against the window, tick gap {tick_gap}"
        exp = stim.build(random.Random(f"r2-{tick_gap}-handshake"), arms=arms)
        starts = [f.start_cycle for f in exp.frames]
        got_kept = [f.start_cycle in starts for f in plain.frames]
        assert got_kept == want_kept, f"{label}: model keeps {got_kept}, spec {want_kept}"
        assert sum(want_kept) == 4 and not exp.discarded
        check_intended(dut, exp, stim, label,
                       {i for i, kept in enumerate(want_kept) if not kept})
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken) == sum(want_kept), f"{label}: {taken} frames taken"
        await release(dut)
    dut._log.info("cover: cp_arm_across_frame (receiver, rx_i sample 2, 1, 0 before the arm "
                  "dropped; 1 and 3 after kept)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def false_start_then_real_start(dut):
    """cp_rx_false_start_edge: a low pulse that the filter passes but that is
    high again at the re-qualification sample, followed by a real frame
    whose start edge falls on sync_i while the receiver is still in START of
    the false start (spec 4.4: the edge register loads in every state). The
    record carries the real edge's timestamp, not the pulse's. Again with an
    arm window between the pulse's edge and the real edge: the pulse's edge
    is stale, the real one is not, so the frame is kept (review R3)."""
    rng = random.Random("uart-rx-false-start-then-real-start")
    await start(dut)
    half = OS // 2
    # (pulse ticks, high ticks): filtered low for the pulse, high again at the
    # re-qualification tick, the real start edge before that tick. Each level
    # also holds on a clock before its first tick sample, so the filter
    # passes it on its third; at OVERSAMPLE 8 that clock also makes the
    # three high votes of the re-qualification a majority, and releases the
    # edge lock on the third high tick sample (spec 4.3, 4.4).
    shapes = [(3, half - 2), (half - 4, half - 3), (half - 3, half - 3)] if OS == 16 else [(3, 3)]
    covered = 0
    for tick_gap in (1, 3):
        for with_arm in (False, True):
            stim = Stimulus(rng, tick_gap)
            stim.idle(3 * OS)
            stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
            pulses = []
            for width, high in shapes * 2:
                before = len(stim.sync)
                stim.hold_passing(0, width)
                stim.hold_passing(1, high)
                pulses.append(next(c for c, level in stim.sync[before:] if level == 0))
                stim.frame(rng.getrandbits(8) | 0x41)
                stim.idle(3 * OS)
            plain = stim.build(random.Random(f"r3-plain-{tick_gap}"))
            arms = []
            if with_arm:
                for pulse, edge in zip(pulses, stim.start_edges):
                    # Window after the pulse's edge load, ending before the real one's.
                    assert edge - pulse >= 4, "no room for a window"
                    arms.append(rng.randint(pulse, edge - 3))
            label = f"false start then real start, tick gap {tick_gap}, arm {with_arm}"
            exp = stim.build(random.Random(f"r3-{tick_gap}-{with_arm}-handshake"), arms=arms)
            assert len(exp.frames) == len(pulses) and not exp.dropped and not exp.discarded
            # The case is the one meant: a false start between the real edge and
            # the frame's start, with the real edge loaded in START.
            for frame, pulse, edge in zip(exp.frames, pulses, stim.start_edges):
                assert frame.edge_cycle == edge, (label, frame, edge)
                assert exp.state_at(frame.edge_cycle) == START, (label, "edge not in START")
                assert any(edge <= fs < frame.start_cycle for fs in exp.false_starts), label
                assert frame.ts == ts_of(edge) != ts_of(pulse)
                covered += 1
            check_intended(dut, exp, stim, label)
            taken = await drive(dut, exp, label)
            assert taken == len(exp.taken) == len(pulses)
            await release(dut)
    dut._log.info("cover: cp_rx_false_start_edge (%d frames whose start edge fell in a "
                  "rejected START keep that edge's timestamp)", covered)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def start_edge_after_early_high_run(dut):
    """cp_rx_start_edge_early: a false start (a low pulse that the filter
    passes, high again at the re-qualification sample), then a high run of
    exactly three tick samples and the clock right before the first, then
    the real start edge on the clock after the third. The pulse's edge sets
    edge_lock; the run releases it on its third tick sample (high_ticks 2,
    high_early: the run began before its first tick sample), so the edge
    register takes the real edge in the next cycle and the record carries
    its timestamp, not the pulse's (spec 4.4). Ticks every cycle (the clock
    before the run opened by moving the ticks after it one clock later),
    one to three and three to five cycles apart. The model's frames against
    that edge and every output against the model in every cycle."""
    rng = random.Random("uart-rx-start-edge-after-early-high-run")
    await start(dut)
    half = OS // 2
    # Low tick samples of the pulse. 16x: the filter flips three ticks into
    # each level, so the line is high again at the re-qualification (tick 8,
    # one tick later when the HUNT->START cycle is a tick) and the real
    # edge's flip comes after it. 8x: the five votes of the re-qualification
    # hold the three high samples, the high level also on the clock before
    # them, and at most two of the pulse's.
    widths = [half - 2, half - 1] if OS == 16 else [3, 4]
    covered = 0
    for name, stim in (("tick gap 1", Stimulus(rng, 1)), ("tick gap 3", Stimulus(rng, 3)),
                       ("ticks 3 to 5 apart", SpacedTicks(rng))):
        stim.idle(3 * OS)
        stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
        cases = []
        for width in widths * 2:
            before = len(stim.sync)
            stim.hold_passing(0, width)
            pulse = stim.sync[before][0]
            stim.hold_passing(1, 3, latest=True)
            rise = stim.sync[-1][0]
            third = stim.now() - 1
            # Spec 4.4: in the third tick cycle sync_i is high, high_ticks is
            # 2 and high_early 1, so edge_lock clears; the fall in the next
            # cycle loads the edge register.
            edge = third + 1
            stim.frame(rng.getrandbits(8) | 0x41, start_at=edge)
            stim.idle(3 * OS)
            cases.append((pulse, rise, third, edge))
        label = f"start edge after an early high run, {name}"
        exp = stim.build(random.Random(f"early-high-run-{name}-handshake"))
        assert len(exp.frames) == len(cases) and not exp.dropped, \
            f"{label}: {len(exp.frames)} frames for {len(cases)} sent"
        ticks = set(stim.ticks)
        for frame, (pulse, rise, third, edge) in zip(exp.frames, cases):
            # The case is the one meant: the run covers three tick samples,
            # the last on its last clock, and one clock before the first; the
            # pulse was a false start before the frame's start.
            run_ticks = [c for c in range(rise, edge) if c in ticks]
            assert len(run_ticks) == 3 and run_ticks[0] == rise + 1 and run_ticks[-1] == third, \
                (label, rise, edge, run_ticks)
            assert any(pulse < fs < frame.start_cycle for fs in exp.false_starts), \
                (label, "no false start between the pulse and the frame", frame)
            assert frame.edge_cycle == edge and frame.ts == ts_of(edge) != ts_of(pulse), \
                (label, frame, "edge", edge, "pulse", pulse)
            covered += 1
        check_intended(dut, exp, stim, label)
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken) == len(cases), f"{label}: {taken} frames taken"
        await release(dut)
    dut._log.info("cover: cp_rx_start_edge_early (%d frames take the real edge right after a "
                  "high run of three tick samples and the clock before them)", covered)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def random_frames_across_arm(dut):
    """cp_arm_across_frame (receiver, random): the random stream of
    random_stimulus with arms (three-cycle ts_clear_i windows) in random
    cycles, some anywhere, some with the window at or next to a frame's
    start edge, start, data_done, strobe or done; every output against the
    model in every cycle, frames discarded from the frame register included."""
    rng = random.Random("uart-rx-random-across-arm")
    await start(dut)
    dropped_total = kept_total = discarded_total = 0
    for segment in range(6):
        stim = random_stimulus(rng, 40, rng.choice([1, 2, 4]))
        plain = stim.build(random.Random(f"uart-rx-arm-plain-{segment}"))
        arms = set(rng.randrange(plain.end) for _ in range(len(plain.frames) // 4 + 1))
        for frame in rng.sample(plain.frames, len(plain.frames) // 4):
            point = rng.choice([frame.edge_cycle, frame.start_cycle, frame.data_done_cycle,
                                frame.strobe_cycle, frame.done_cycle, frame.done_cycle + 1])
            arms.add(point + rng.choice([-3, -2, -1, 0, 0, 1]))
        arms = sorted(c for c in arms if 0 <= c < plain.end)
        label = f"random across arm {segment}"
        exp = stim.build(random.Random(f"uart-rx-arm-{segment}-handshake"), arms=arms)
        assert len(exp.frames) + len(exp.dropped) == len(plain.frames), \
            f"{label}: clears changed which frames the receiver followed"
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
        await release(dut)
        dropped_total += len(exp.dropped)
        kept_total += len(exp.taken)
        discarded_total += len(exp.discarded)
        dut._log.info("%s: %d arms, %d frames dropped, %d discarded, %d kept", label, len(arms),
                      len(exp.dropped), len(exp.discarded), len(exp.taken))
    assert dropped_total and kept_total, "random clears dropped nothing or everything"
    dut._log.info("cover: cp_arm_across_frame (receiver, random: %d dropped, %d discarded, "
                  "%d kept)", dropped_total, discarded_total, kept_total)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def clear_in_data_done_cycle(dut):
    """cp_arm_across_frame (receiver, data_done): ts_clear_i in the very
    cycle in which a frame's data_done_o is due (the cycle after its last
    data sample). The frame's start edge was latched before the clear, so
    it is dropped whole (spec 4.4): no data_done_o in that cycle, no
    strobe_o, done_o or frame_valid_o after it. Formats with and without
    parity, one and two stop bits; the frame after each is kept."""
    rng = random.Random("uart-rx-clear-in-data-done")
    await start(dut)
    for tick_gap in (1, 3):
        stim = Stimulus(rng, tick_gap)
        stim.idle(3 * OS)
        formats = [(8, PAR_NONE, 0), (7, PAR_EVEN, 1), (9, PAR_ODD, 0), (5, PAR_NONE, 1)]
        for bits, parity, two_stop in formats:
            stim.set_cfg(data_bits=bits, parity=parity, two_stop=two_stop)
            stim.frame(rng.getrandbits(bits) | 1)
            stim.idle(2 * OS)
            stim.frame(rng.getrandbits(bits) | 1)
            stim.idle(3 * OS)
        plain = stim.build(random.Random(f"data-done-plain-{tick_gap}"))
        check_intended(dut, plain, stim, f"data_done clear, tick gap {tick_gap}, no clear")
        victims = set(range(0, 2 * len(formats), 2))
        clears = [plain.frames[index].data_done_cycle for index in sorted(victims)]
        label = f"clear in the data_done cycle, tick gap {tick_gap}"
        exp = stim.build(random.Random(f"data-done-{tick_gap}-handshake"), clears)
        assert all(f.data_done_cycle == -1 and f.strobe_cycle == -1 for f in exp.dropped)
        check_intended(dut, exp, stim, label, victims)
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
        await release(dut)
    dut._log.info("cover: cp_arm_across_frame (receiver, clear in the data_done cycle)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def frame_register_discarded_in_window(dut):
    """Review R1 at unit level (spec 4.4): a frame that completed before the
    arm and still waits in the frame register (frame_valid_o high,
    frame_ready_i low) is discarded during ts_clear_i: frame_valid_o falls
    after the first window cycle without ready. The frame completes one,
    two or three cycles before the arm (one and two stop bits, a parity
    error and a break among them); the frame after each is kept."""
    rng = random.Random("uart-rx-frame-register-discarded")
    await start(dut)
    for tick_gap in (1, 3):
        stim = Stimulus(rng, tick_gap)
        stim.idle(3 * OS)
        cases = []
        for two_stop in (0, 1):
            stim.set_cfg(data_bits=8, parity=PAR_EVEN, two_stop=two_stop)
            for lead, kind in ((1, "ok"), (2, "parity"), (3, "ok"), (1, "break")):
                cases.append(lead)
                stim.frame(rng.getrandbits(8) | 0x11 if kind != "break" else 0, kind)
                stim.idle(3 * OS)
                stim.frame(rng.getrandbits(8) | 0x11)
                stim.idle(3 * OS)
        plain = stim.build(random.Random(f"discard-plain-{tick_gap}"))
        arms, force_ready, victims = [], {}, []
        for index, lead in enumerate(cases):
            frame = plain.frames[2 * index]
            arm = frame.done_cycle + lead
            arms.append(arm)
            victims.append(frame.start_cycle)
            # Not taken from its completion through the first window cycle.
            force_ready.update({c: 0 for c in range(frame.done_cycle + 1, arm + 1)})
            # The frame after it is taken at once.
            force_ready[plain.frames[2 * index + 1].done_cycle + 1] = 1
        label = f"frame register discarded in the window, tick gap {tick_gap}"
        exp = stim.build(random.Random(f"discard-{tick_gap}-handshake"), arms=arms,
                         force_ready=force_ready)
        assert not exp.dropped
        assert [f.start_cycle for f in exp.discarded] == victims, f"{label}: model discards"
        assert len(exp.taken) == len(cases)
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
        await release(dut)
    dut._log.info("cover: cp_arm_across_frame (receiver, a completed frame not yet taken is "
                  "discarded in the window)")


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def adopt_holds_start_and_capture(dut):
    """adopt_i (a changing adoption, spec 2.3): in a cycle with adopt_i the
    receiver does not leave HUNT, and a frame whose first low-line cycle in
    HUNT meets adopt_i starts in the next cycle (same timestamp); adopt_i in
    other states changes nothing. capture_i in random stretches: capt is
    taken at the strobe and kept through a second stop bit, inflight_o from
    the cycle after the strobe through the grant (spec 4.5). Random streams
    against the model in every cycle. Cover: cp_cfg_adopt_start_cycle
    (receiver), cp_rx_capt, cp_rx_inflight."""
    rng = random.Random("uart-rx-adopt-capture")
    await start(dut)
    held = kept_capt = captured = 0
    for segment in range(6):
        stim = random_stimulus(rng, 40, rng.choice([1, 2, 4]))
        plain = stim.build(random.Random(f"uart-rx-adopt-{segment}-plain"))
        starts = [f.start_cycle for f in plain.frames + plain.dropped]
        chosen = set(rng.sample(starts, min(len(starts), 12)))
        chosen |= {rng.randrange(plain.end) for _ in range(40)}
        stim.adopts = chosen
        runs = bytearray()
        level = 0
        while len(runs) < plain.end * 2 + 1000:
            runs += bytes([level]) * rng.choice([5, 40, 300, 2000])
            level ^= 1
        stim.capture = lambda c, runs=runs: runs[c] if c < len(runs) else 0
        exp = stim.build(random.Random(f"uart-rx-adopt-{segment}-handshake"))
        label = f"adopt and capture segment {segment}"
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken)
        new_starts = {f.start_cycle for f in exp.frames + exp.dropped}
        held += sum(1 for c in chosen if c in starts and c + 1 in new_starts)
        captured += sum(f.capt for f in exp.frames)
        kept_capt += sum(1 for f in exp.frames if f.capt and f.done_cycle != f.strobe_cycle
                         and not exp.capture[f.done_cycle])
        await release(dut)
    dut._log.info("adopt_i held %d starts by one cycle; %d frames captured, %d two-stop frames "
                  "kept capt after capture_i fell", held, captured, kept_capt)
    assert held and captured and kept_capt, "adoption or capture cases not reached"
    dut._log.info("cover: cp_cfg_adopt_start_cycle (receiver)")
    dut._log.info("cover: cp_rx_capt")
    dut._log.info("cover: cp_rx_inflight")


class SpacedTicks(Stimulus):
    """Ticks three to five cycles apart: room between two ticks for a
    one-clock pulse of sync_i that no tick samples."""

    def _tick(self, index):
        while len(self.ticks) <= index:
            last = self.ticks[-1] if self.ticks else 4
            self.ticks.append(last + self.rng.randint(3, 5))
        return self.ticks[index]


# High pulses in a start bit before the filter flips (spec 4.4): (low tick
# samples before the pulse, shape). "clock": one clock of sync_i high between
# two ticks, sampled by none; "tick": one tick sample high.
START_PULSES = [(1, "clock"), (2, "clock"), (1, "tick"), (2, "tick")]


def frame_with_start_pulse(stim, data, first_low, shape):
    """An 8N1 frame whose start bit holds a high pulse after ``first_low``
    low tick samples. Returns (the cycle sync_i fell for the start bit, the
    cycle it fell again at the pulse's end)."""
    assert stim.level == 1 and stim.cfg.data_bits == 8 and not stim.cfg.two_stop
    before = len(stim.sync)
    # At 8x two low tick samples before the pulse from the first one's clock:
    # that low run is then not long (spec 4.6), and no long start (spec 4.3)
    # comes before the pulse.
    stim.hold(0, first_low, at=stim._tick(stim.position) if OS == 8 and first_low == 2 else None)
    if shape == "clock":
        stim.sub_tick_pulse(level=1)
        assert len(stim.sync) == before + 3, "no room for a one-clock pulse"
        stim.hold(0, OS - first_low)
    else:
        stim.hold(1, 1)
        stim.hold(0, OS - first_low - 1)
    edge, pulse_end = [c for c, level in stim.sync[before:] if level == 0][:2]
    for bit in range(8):
        stim.hold((data >> bit) & 1, OS)
    stim.hold(1, OS)
    stim.start_edges.append(edge)
    stim.intended.append((data, "ok"))
    return edge, pulse_end


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def start_edge_held_through_start_pulse(dut):
    """cp_rx_start_edge_held: a high pulse of one clock (between two ticks)
    or of one tick sample inside the start bit, after one or two low tick
    samples, before the filter passes the start: its falling edge never
    replaces the start edge (spec 4.4, edge_lock), so the record carries the
    timestamp of the first fall of sync_i. Then with an arm whose ts_clear_i
    window covers or follows that edge's load and ends before the pulse's
    falling edge: the start edge is stale and stays so, the frame is dropped
    whole. At 8x a start edge before two low tick samples falls on the
    first one's clock, so that no long start (spec 4.3) comes before the
    pulse. Every output against the model in every cycle, the records also
    against the bytes sent and their first falling edge."""
    rng = random.Random("uart-rx-start-edge-held")
    await start(dut)
    held = dropped = 0
    for with_arm in (False, True):
        stim = SpacedTicks(rng)
        stim.idle(3 * OS)
        stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
        edges = []
        for first_low, shape in START_PULSES * 2:
            edges.append(frame_with_start_pulse(stim, rng.getrandbits(8) | 0x81, first_low,
                                                shape))
            stim.idle(2 * OS)
        plain = stim.build(random.Random(f"start-edge-held-plain-{with_arm}"))
        assert len(plain.frames) == len(edges)
        for frame, (edge, pulse_end) in zip(plain.frames, edges):
            # The case is the one meant: the pulse's edge comes before the start.
            assert pulse_end < frame.start_cycle, ("pulse after the start", frame, pulse_end)
        arms = [rng.randint(edge - 2, pulse_end - 3) for edge, pulse_end in edges] \
            if with_arm else []
        label = f"start edge held through a start-bit pulse, arm {with_arm}"
        exp = stim.build(random.Random(f"start-edge-held-{with_arm}-handshake"), arms=arms)
        if with_arm:
            assert len(exp.dropped) == len(edges) and not exp.frames, f"{label}: model keeps"
            check_intended(dut, exp, stim, label, set(range(len(edges))))
            dropped += len(exp.dropped)
        else:
            check_intended(dut, exp, stim, label)
            held += len(exp.frames)
        taken = await drive(dut, exp, label)
        assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
        await release(dut)
    dut._log.info("%d frames kept their first falling edge through a start-bit pulse, %d on a "
                  "stale edge dropped", held, dropped)
    dut._log.info("cover: cp_rx_start_edge_held")


# ------------------------------------------------------ the stop decision
# Tick grids of the stop-decision tests, (name, ACC_W, baud_inc): 115,200
# baud from the 50 MHz clock (P = 54.254 clocks at 8x, 27.127 at 16x) and a
# tick period of 3.3 clocks (26.4 clocks a bit at 8x).
STOP_GRIDS = {8: [("P 54.254", 32, 79_164_837), ("P 3.3", 32, 1_301_505_241)],
              16: [("P 27.127", 24, 618_475), ("P 3.3", 32, 1_301_505_241)]}
SETTLE = int(OS == 8)       # the stop decision cycle: the tick at 16x, the cycle after at 8x


class GridStimulus(Stimulus):
    """Ticks of a phase accumulator of ``acc_w`` bits stepped by ``baud_inc``
    (spec 3), a tick period of 2^acc_w / baud_inc clocks; without them a
    tick in every cycle. ``plans`` holds, per intended frame, where
    check_stop_decisions finds its stop samples (None: not placed)."""

    def __init__(self, rng, acc_w=None, baud_inc=None):
        super().__init__(rng)
        self.acc = PhaseAccumulator(acc_w, baud_inc) if acc_w else None
        self.acc_w = acc_w
        self.plans = []

    def phase_increments(self, end):
        """The accumulator's own constant increment (spec 3); without one a
        tick in every cycle, fitted as in Stimulus."""
        if self.acc is None:
            return super().phase_increments(end)
        return self.acc_w, [self.acc.inc] * end

    def _tick(self, index):
        if self.acc is None:
            return super()._tick(index)
        while len(self.ticks) <= index:
            last = self.ticks[-1] if self.ticks else 4
            self.ticks.append(self.acc.next_tick_after(last))
        return self.ticks[index]

    def plain(self, data, kind="ok", placed=True):
        """Stimulus.frame with its plan; ``placed``: it starts on a clean high line."""
        first_low = self.position
        self.frame(data, kind)
        low_last = kind == "break" or kind.startswith("stop2") or (
            kind.startswith("stop1") and not self.cfg.two_stop)
        self.plans.append(self._plan(first_low, int(not low_last)) if placed else None)

    def _plan(self, first_low, last_stop):
        cfg = self.cfg
        return first_low, 1 + cfg.data_bits + (cfg.parity != PAR_NONE), cfg.two_stop, last_stop


def sample_tick_index(stim, first_low, position):
    """Index in stim.ticks of the sample tick of bit ``position`` (0: the
    start bit) of a frame whose start bit is first sampled low on tick
    ``first_low`` after a clean high line (spec 4.2, 4.3): the filter flips
    on the third low tick sample, the HUNT->START cycle follows that tick (a
    tick in it is not counted), and the sampling table counts HALF + OS x
    position ticks from there (at 8x with a lead of 0)."""
    start_cycle = stim._tick(first_low + 2) + 1
    uncounted = int(stim._tick(first_low + 3) == start_cycle)
    return first_low + 2 + uncounted + OS // 2 + OS * position


def align_short_pulse(stim, position, period):
    """Idle ticks until, for a frame started now, the three tick samples that
    end at bit ``position``'s sample tick span less than two tick periods:
    a pulse from the clock of the first through the clock of the third then
    lasts under 2P (spec 4.2, "Pulses under two ticks")."""
    while True:
        sample = sample_tick_index(stim, stim.position, position)
        if stim._tick(sample) - stim._tick(sample - 2) < 2 * period:
            return
        stim.idle(1)


def shaped_frame(stim, data, kind, stops, shape_at, shape="pulse", beyond=0):
    """One frame under stim.cfg on a clean high line, its stop bits at the
    levels ``stops``, and in bit ``shape_at`` (a position, 0 the start bit)
    one of two shapes around that bit's sample tick. "pulse": the other level
    on exactly the three tick samples that end at the sample tick, from the
    clock of the first through the clock of the third and ``beyond`` clock
    samples more. "late_rise": the other level from the bit's start through
    the clock before the first of those three samples. ``kind``: the record
    check_intended expects. Returns the tick index of the pulse's first
    sample."""
    cfg = stim.cfg
    bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
    if cfg.parity != PAR_NONE:
        bits.append(parity_bit(data, cfg.parity))
    bits += stops
    assert len(stops) == 1 + cfg.two_stop and stim.level == 1
    first_low = stim.position
    before = len(stim.sync)
    pulse_first = None
    for position, bit in enumerate(bits):
        if position == 1:
            stim.start_edges.append([c for c, level in stim.sync[before:] if level == 0][0])
        if position != shape_at:
            stim.hold(bit, OS)
            continue
        sample = sample_tick_index(stim, first_low, position)
        pulse_first = sample - 2
        offset = pulse_first - stim.position
        if shape == "pulse":
            stim.hold(bit, offset)
            stim.hold(1 - bit, 3, at=stim._tick(pulse_first))
            stim.hold(bit, OS - offset - 3, at=stim._tick(sample) + 1 + beyond)
        else:
            stim.hold(1 - bit, offset)
            stim.hold(bit, OS - offset, at=stim._tick(pulse_first))
    stim.intended.append((data, kind))
    last = len(bits) - 1
    if kind == "break":
        last_stop = 0
    elif shape_at == last and shape == "pulse" and beyond:
        last_stop = 1 - stops[-1]
    else:
        last_stop = stops[-1]
    stim.plans.append(stim._plan(first_low, last_stop))
    return pulse_first


def check_stop_decisions(exp, stim, label, seen):
    """Spec 4.3 and 5.2 from the tick grid, independent of the model: each
    placed frame's stop strobe (with framing_o and brk_o) one cycle after its
    first stop sample tick at 8x, at that tick at 16x; its completion
    (done_o) there, or likewise at the second stop sample tick, one bit
    later; the state entered from the decision cycle (HUNT with the last
    stop sample 1, LINE_WAIT with it 0, BREAK_WAIT after a break), and a
    set of the filter there exactly when the last stop sample is 1 on a
    low filtered line, at 8x only. The model's frames and the cycles drive
    saw (``seen``) must show these. Returns the number of frames placed."""
    assert len(exp.frames) == len(stim.plans), f"{label}: frames not as sent"
    placed = 0
    for index, (frame, plan, (_, kind)) in enumerate(zip(exp.frames, stim.plans, stim.intended)):
        if plan is None:
            continue
        first_low, stop_position, two_stop, last_stop = plan
        where = f"{label}: frame {index} ({kind})"
        stop_tick = stim.ticks[sample_tick_index(stim, first_low, stop_position)]
        strobe = stop_tick + SETTLE
        if two_stop and kind != "break":
            done = stim.ticks[sample_tick_index(stim, first_low, stop_position + 1)] + SETTLE
        else:
            done = strobe
        assert frame.stop_tick_cycle == stop_tick, f"{where}: model stop tick {frame}"
        assert (frame.strobe_cycle, frame.done_cycle) == (strobe, done), \
            f"{where}: model strobe/done {frame.strobe_cycle}/{frame.done_cycle}, " \
            f"grid {strobe}/{done}"
        want = BREAK_WAIT if kind == "break" else HUNT if last_stop else LINE_WAIT
        states = (exp.state_at(done), exp.state_at(done + 1))
        assert states == (STOP1 if done == strobe else STOP2, want), \
            f"{where}: model states {states} around the decision cycle {done}"
        # At 16x the stop sample is the filtered line itself.
        assert OS == 8 or want != HUNT or exp.line[done], f"{where}: 16x stop 1 on a low line"
        want_set = OS == 8 and want == HUNT and not exp.line[done]
        assert exp.filt_set[done] == want_set, \
            f"{where}: model filt_set_o {exp.filt_set[done]} in the decision cycle {done}"
        assert strobe in seen.get("strobe", ()) and done in seen.get("done", ()), \
            f"{where}: no strobe_o in cycle {strobe} or no done_o in cycle {done}"
        flags = (strobe in seen.get("framing", ()), strobe in seen.get("brk", ()))
        assert flags == (kind in ("stop1", "stop1_full"), kind == "break"), \
            f"{where}: framing_o, brk_o at the strobe {flags}"
        placed += 1
    return placed


async def run_stop_case(dut, stim, label, seed):
    """Model run, every output against the model in every cycle, then the
    frames against the bytes sent (so that frames not as sent are the
    design's as well as the model's); returns (expectation, cycles drive
    saw)."""
    exp = stim.build(random.Random(f"{seed}-handshake"))
    seen = {}
    taken = await drive(dut, exp, label, seen=seen)
    assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
    await release(dut)
    check_intended(dut, exp, stim, label)
    return exp, seen


# Pulses under two ticks on a stop sample: (parity, two_stop, data, stop bit
# holding the pulse, the OVERSAMPLE values that run it at 115,200 baud as
# well as at P = 3.3).
STOP_PULSE_CASES = [
    (PAR_NONE, 0, 0x5A, 1, (8, 16)),
    (PAR_NONE, 0, 0x00, 1, (8, 16)),
    (PAR_NONE, 1, 0x5A, 2, (8,)),
    (PAR_EVEN, 0, 0x00, 1, ()),
    (PAR_NONE, 1, 0x00, 1, ()),
    (PAR_NONE, 1, 0x00, 2, ()),
]


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def stop_pulse_under_two_ticks(dut):
    """cp_rx_late_stop (changed), target 3 in the stop bits (spec 4.3,
    "Sampling at OVERSAMPLE = 8"): a low pulse shorter than two ticks on
    exactly the three tick samples that end at a stop sample tick, from the
    clock of the first through the clock of the third, in the first stop bit
    of 8N1 frames 0x5A and 0x00 and of an 8E1 frame 0x00, in the second stop
    bit of 8N2 frames 0x5A and 0x00 and the first of an 8N2 frame 0x00, each
    followed right behind (no idle bit) by 0xA5. The stop sample stays high:
    no framing error, no break, and the next frame is received as sent (at
    8x on the pulse's falling edge, less than three ticks before its own,
    spec 4.4). At P = 3.3 and at 115,200 baud (P = 54.254 clocks at 8x, the
    first three cases; 27.127 at 16x, where the glitch filter alone removes
    the pulse, the first two). Against the model in every cycle, the bytes
    sent, and the stop decision cycles from the tick grid."""
    rng = random.Random("uart-rx-stop-pulse")
    await start(dut)
    placed = 0
    for grid, acc_w, baud_inc in STOP_GRIDS[OS]:
        stim = GridStimulus(rng, acc_w, baud_inc)
        stim.idle(2 * OS)
        for parity, two_stop, data, stop, at_115200 in STOP_PULSE_CASES:
            if grid.startswith("P 3.3") or OS in at_115200:
                stim.set_cfg(data_bits=8, parity=parity, two_stop=two_stop)
                stop_position = 1 + 8 + (parity != PAR_NONE) + stop - 1
                period = (1 << acc_w) / baud_inc
                last_bit = stop == 1 + two_stop
                align_short_pulse(stim, stop_position, period)
                pulse = shaped_frame(stim, data, "ok", [1] * (1 + two_stop), stop_position)
                pulse_fall, pulse_rise = stim._tick(pulse), stim.sync[-1][0]
                # The case is the one meant: low on three tick samples and on
                # no clock sample beyond them, a pulse under two tick periods.
                run_ticks = [t for t in stim.ticks if pulse_fall <= t < pulse_rise]
                assert len(run_ticks) == 3 and run_ticks[-1] + 1 == pulse_rise
                assert pulse_rise - 1 - pulse_fall < 2 * period
                stim.plain(0xA5, placed=not (last_bit and OS == 8))
                if OS == 8 and last_bit:
                    # The edge lock holds since the pulse's falling edge.
                    stim.start_edges[-1] = pulse_fall
                stim.idle(OS)
        label = f"stop pulse under two ticks, {grid}"
        exp, seen = await run_stop_case(dut, stim, label, f"stop-pulse-{grid}")
        placed += check_stop_decisions(exp, stim, label, seen)
        assert not any(f.framing_err or f.brk for f in exp.frames), label
    dut._log.info("stop pulses under two ticks: %d frames placed on the tick grid, none with a "
                  "framing error or break", placed)
    dut._log.info("cover: cp_rx_late_stop (changed)")


# Stop samples that stay low, or that a run of three votes decides with the
# clock after it on the run's level: (parity, two_stop, data, kind, stop
# levels, bit of the shape counted back from the end (-1: the last stop bit;
# None: no shape), shape, clock samples beyond the pulse, 8x only). A 16x
# sample is the filtered line, so the shapes decided by the clock after the
# tick exist only at 8x.
STOP_LOW_CASES = [
    (PAR_NONE, 0, 0x5A, "stop1", (1,), -1, "pulse", 1, True),
    (PAR_NONE, 0, 0x5A, "ok", (1,), -1, "late_rise", 0, True),
    (PAR_NONE, 0, 0x5A, "stop1", (0,), None, "", 0, False),
    (PAR_NONE, 0, 0x5A, "stop1", (0,), -1, "pulse", 0, False),
    (PAR_NONE, 1, 0x5A, "stop2", (1, 0), -1, "pulse", 0, False),
    (PAR_NONE, 0, 0x00, "break", (0,), None, "", 0, False),
    (PAR_NONE, 0, 0x00, "break", (0,), -1, "pulse", 0, False),
    (PAR_EVEN, 1, 0x00, "break", (0, 0), -2, "pulse", 0, False),
]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def stop_low_and_break_kept(dut):
    """cp_rx_late_stop (kept and changed), spec 4.3: stop samples that are
    low stay low, and a run of three votes ending on the stop sample tick
    keeps its level when the clock after it has that level. 8N1 0x5A: the
    stop bit low on three tick samples ending at its sample tick and one
    clock more (a pulse over two ticks at 8x): framing error; the stop bit
    low from its start through the clock before the first of the three tick
    samples that end at its sample tick, high from that sample on (three
    high votes, the clock before them low, the clock after them high): no
    framing error. At both rates: a stop bit low for
    the whole bit, also with a high pulse under two ticks on the three tick
    samples that end at its sample tick (and in the second stop bit of
    8N2): framing error; an all-zero 8N1 frame with its stop bit low, also
    with such a pulse, and an 8E2 all-zero frame with the pulse in its first
    stop bit: one break each. Each case on an idle line, at P = 3.3, against
    the model in every cycle, the bytes sent, and the stop decision cycles
    from the tick grid."""
    rng = random.Random("uart-rx-stop-low")
    await start(dut)
    grid, acc_w, baud_inc = STOP_GRIDS[OS][1]
    period = (1 << acc_w) / baud_inc
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.idle(2 * OS)
    for parity, two_stop, data, kind, stops, shape_at, shape, beyond, os8_only in \
            STOP_LOW_CASES:
        if os8_only and OS != 8:
            continue
        stim.set_cfg(data_bits=8, parity=parity, two_stop=two_stop)
        last = 1 + 8 + (parity != PAR_NONE) + two_stop
        position = None if shape_at is None else last + 1 + shape_at
        if position is not None and shape == "pulse" and not beyond:
            align_short_pulse(stim, position, period)
        stops = [0] * len(stops) if kind == "break" else list(stops)
        shaped_frame(stim, data, kind, stops, position, shape or "pulse", beyond)
        # A low stop bit ends at the bit's end; the line is high after it.
        stim.idle(2 * OS + 2)
        stim.plain(0xC3)
        stim.idle(OS)
    label = f"stop low and break kept, {grid}"
    exp, seen = await run_stop_case(dut, stim, label, "stop-low")
    placed = check_stop_decisions(exp, stim, label, seen)
    dut._log.info("%s: %d frames placed on the tick grid, %d framing errors, %d breaks", label,
                  placed, sum(f.framing_err for f in exp.frames), sum(f.brk for f in exp.frames))
    dut._log.info("cover: cp_rx_late_stop (kept)")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def stop_decision_ticks_every_cycle(dut):
    """Spec 4.3, STOP1 and STOP2, with a tick in every cycle (a tick period
    under two clocks): at 8x the stop strobe cycle of a two-stop frame is a
    tick, which counts towards the second stop bit, so its sample comes one
    bit (OS ticks) after the first; BREAK_WAIT (a break), LINE_WAIT (the
    last stop sample low) and HUNT (back to back) are entered from the
    decision cycle, the cycle after the stop sample tick at 8x, and the
    next start is detected after it. 8N2 and 8N1 frames: good, first stop
    bit low, second stop bit low or low to its end, the only stop bit low
    to its end, break; each followed by a frame (right behind where the
    receiver returns to HUNT). Against the model in every cycle, the bytes
    sent, and the stop decision cycles from the tick count."""
    rng = random.Random("uart-rx-stop-ticks-every-cycle")
    await start(dut)
    stim = GridStimulus(rng)
    stim.idle(2 * OS)
    cases = [(1, "ok", 0), (1, "stop1", OS), (1, "stop2", 2 * OS), (1, "stop2_full", 2 * OS),
             (1, "break", 2 * OS), (0, "ok", 0), (0, "stop1_full", 2 * OS), (0, "break", 2 * OS)]
    for two_stop, kind, idle in cases:
        stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=two_stop)
        stim.plain(0x00 if kind == "break" else 0x5A, kind)
        stim.idle(idle)
        stim.plain(0xA5)
        stim.idle(2 * OS)
    label = "stop decision, ticks every cycle"
    exp, seen = await run_stop_case(dut, stim, label, "stop-every-cycle")
    placed = check_stop_decisions(exp, stim, label, seen)
    ticks = set(stim.ticks)
    two_stop_frames = [f for f, (_, kind) in zip(exp.frames, stim.intended)
                       if f.done_cycle != f.strobe_cycle]
    assert two_stop_frames and all(f.strobe_cycle in ticks for f in two_stop_frames), label
    states = [exp.state_at(f.done_cycle + 1) for f in exp.frames]
    assert {BREAK_WAIT, LINE_WAIT, HUNT} <= set(states), f"{label}: states {states}"
    dut._log.info("%s: %d frames placed, %d two-stop frames with a tick in the strobe cycle",
                  label, placed, len(two_stop_frames))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def clear_at_stop_decision(dut):
    """cp_arm_across_frame (receiver, stop decision), spec 4.4: ts_clear_i
    for one cycle at a first or second stop sample tick, or in the cycle
    after it (the 8x decision cycle). A frame still in progress is dropped
    whole: at 8x every one of these; at 16x the frame has completed at its
    last stop sample tick, so a clear in the cycle after it meets a frame
    the packer takes in that cycle. A clear at the second stop bit leaves
    the strobe raised before it. 8N1 and 8N2 frames, each followed by a kept
    frame; outcomes fixed by the case list, at P = 3.3 and with a tick in
    every cycle, against the model in every cycle."""
    rng = random.Random("uart-rx-clear-at-stop")
    await start(dut)
    # (two_stop, stop sample, clock after its tick): dropped at 8x always, at 16x
    # unless it is the cycle after the last stop sample tick.
    cases = [(0, 1, 0), (0, 1, 1), (1, 1, 0), (1, 1, 1), (1, 2, 0), (1, 2, 1)]
    grids = [STOP_GRIDS[OS][1], ("ticks every cycle", None, None)]
    for grid, acc_w, baud_inc in grids:
        stim = GridStimulus(rng, acc_w, baud_inc)
        stim.idle(2 * OS)
        clears, force_ready, want = [], {}, []
        for two_stop, stop, after in cases:
            stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=two_stop)
            first_low = stim.position
            stim.plain(rng.getrandbits(8) | 0x11)
            stim.idle(2 * OS)
            stim.plain(rng.getrandbits(8) | 0x11)
            stim.idle(2 * OS)
            m_stop = 1 + 8 + stop - 1
            tick = stim.ticks[sample_tick_index(stim, first_low, m_stop)]
            clears.append(tick + after)
            completed = (OS == 16 and after and stop == 1 + two_stop)
            want += ["kept" if completed else "dropped", "kept"]
            # Each frame is taken as soon as it is offered.
            done = stim.ticks[sample_tick_index(stim, first_low, 9 + two_stop)] + SETTLE
            force_ready[done + 1] = 1
        label = f"clear at the stop decision, {grid}"
        exp = stim.build(random.Random(f"clear-stop-{grid}-handshake"), clears,
                         force_ready=force_ready)
        followed = sorted(exp.frames + exp.dropped, key=lambda f: f.start_cycle)
        got = ["dropped" if f.dropped else "kept" for f in followed]
        assert got == want and not exp.discarded, f"{label}: model {got}, cases {want}"
        for (two_stop, stop, after), frame in zip(cases, followed[::2]):
            if frame.dropped:
                # A strobe raised before the clear stays; none from it on.
                assert (frame.strobe_cycle >= 0) == (stop == 2 or OS == 16 and after), \
                    (label, two_stop, stop, after, frame)
        dropped = {index for index, outcome in enumerate(want) if outcome == "dropped"}
        check_intended(dut, exp, stim, label, dropped)
        seen = {}
        taken = await drive(dut, exp, label, seen=seen)
        assert taken == len(exp.taken) == want.count("kept"), f"{label}: {taken} frames taken"
        assert not set(clears) & set(seen.get("strobe", []) + seen.get("done", [])), \
            f"{label}: strobe_o or done_o in a clear cycle"
        await release(dut)
    dut._log.info("cover: cp_arm_across_frame (receiver, a clear at a stop sample tick or its "
                  "decision cycle)")


# ------------------------------------- stop pulses in back-to-back frames
# 8N1 frames back to back, each with a low pulse under two ticks on the three
# tick samples that end at its first stop sample tick; the frame right behind
# such a frame carries a second pulse: (data, second pulse as (bit position,
# ticks it ends before that bit's sample tick), "random" for a random place
# drawn by back_to_back_stimulus, None for none). Three ticks before is where
# a frame timed from the stop pulse's falling edge (lead 2, the filter
# flipping a tick early) would take its sample, so a pulse there in a bit of
# the other level than the bit before it would outvote that sample. A second
# pulse in the stop bit (position 9) stands in for that frame's stop pulse.
BACK_TO_BACK_FRAMES = [(0x11, None), (0xFF, (1, 3)), (0x7E, (9, 3)), (0xA5, None)]
# Random bytes after them, per tick grid of STOP_GRIDS: few on the long
# frames at 115,200 baud, more at P = 3.3.
BACK_TO_BACK_RANDOM = (2, 8)
BACK_TO_BACK_STOP = 9
# Idle ticks ahead of a frame, at most a quarter bit, where the tick grid
# puts a pulse's three tick samples two periods or more apart; at 8x up to
# one keeps the high run after the previous stop pulse under three tick
# samples.
BACK_TO_BACK_IDLE_MAX = OS // 4


def span_under_two_periods(stim, last, period):
    """The tick samples last-2 .. last lie under two tick periods apart, so a
    pulse from the clock of the first through the clock of the third lasts
    under 2P (spec 4.2, "Pulses under two ticks")."""
    return stim._tick(last) - stim._tick(last - 2) < 2 * period


def run_is_long(stim, first, last):
    """Spec 4.6 for a low run of sync_i in cycles ``first`` .. ``last`` under
    the stimulus's constant increment: long in its last cycle, (last -
    first) x inc >= 2^(ACC_W+1)."""
    return (last - first) * stim.acc.inc >= 1 << (stim.acc_w + 1)


def pulsed_frame(stim, data, pulses):
    """One 8N1 frame on a high line with ``pulses``, {bit position: ticks
    back}: the other level on the three tick samples ending that many ticks
    before the bit's sample tick (sample_tick_index), from the clock of the
    first through the clock of the third. Returns the cycle of the start
    edge and the (fall, rise) cycles of each pulse, in bit order."""
    assert stim.level == 1 and stim.cfg.data_bits == 8 and stim.cfg.parity == PAR_NONE
    bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
    first_low = stim.position
    edges = []
    for position, bit in enumerate(bits):
        if position not in pulses:
            stim.hold(bit, OS)
        else:
            last = sample_tick_index(stim, first_low, position) - pulses[position]
            offset = last - 2 - stim.position
            assert 0 < offset and offset + 3 <= OS
            stim.hold(bit, offset)
            stim.hold(1 - bit, 3, at=stim._tick(last - 2))
            stim.hold(bit, OS - offset - 3, at=stim._tick(last) + 1)
            edges.append((stim._tick(last - 2), stim._tick(last) + 1))
        if position == 0:
            start_edge = stim.sync[-1][0]
    stim.start_edges.append(start_edge)
    stim.intended.append((data, "ok"))
    stim.plans.append(stim._plan(first_low, 1))
    return start_edge, edges


def back_to_back_stimulus(rng, acc_w, baud_inc, randoms):
    """BACK_TO_BACK_FRAMES and ``randoms`` random bytes under the
    rules above, each frame behind the previous one with the fewest idle
    ticks that put every pulse of it under two tick periods. A frame behind
    a stop pulse whose high run to its start edge the edge lock keeps has
    the pulse's edge as its start edge (spec 4.4) and no plan for
    check_stop_decisions. Returns the stimulus, per frame behind a stop
    pulse (data, its second pulse, idle ticks, tick samples of the high run
    from the stop pulse's rise to the frame's start edge), and per frame on
    a pulse's edge (frame index, that edge's cycle, its first low tick
    sample)."""
    period = (1 << acc_w) / baud_inc
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
    stim.idle(2 * OS)
    frames = BACK_TO_BACK_FRAMES + [(rng.getrandbits(8), "random")
                                    for _ in range(randoms)]
    behind, kept, stop_rise, stop_fall = [], [], None, None
    for data, second in frames:
        assert (second is not None) == (stop_rise is not None) or second == "random"
        if stop_rise is None:
            second = None
        bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
        idle = 0
        while True:
            first_low = stim.position + idle

            def fits(position, back):
                last = sample_tick_index(stim, first_low, position) - back
                return span_under_two_periods(stim, last, period)

            if second is None:
                choice = None
            elif second == "random":
                early = [(m, 3) for m in range(1, BACK_TO_BACK_STOP + 1)
                         if bits[m] != bits[m - 1] and fits(m, 3)]
                own = [(m, 0) for m in range(1, BACK_TO_BACK_STOP) if fits(m, 0)]
                choice = rng.choice(early + own) if early + own else "none"
            else:
                choice = second if fits(*second) else "none"
            pulses = {} if choice in (None, "none") else dict([choice])
            if choice != "none" and (BACK_TO_BACK_STOP in pulses or fits(BACK_TO_BACK_STOP, 0)):
                break
            idle += 1
            assert stop_rise is None or idle <= BACK_TO_BACK_IDLE_MAX, \
                f"no idle of {BACK_TO_BACK_IDLE_MAX} ticks or less fits frame {data:#x}"
        stim.idle(idle)
        if BACK_TO_BACK_STOP not in pulses:
            pulses[BACK_TO_BACK_STOP] = 0
        start_edge, edges = pulsed_frame(stim, data, pulses)
        if stop_rise is not None:
            high = sum(1 for t in stim.ticks if stop_rise <= t < start_edge)
            behind.append((data, choice, idle, high))
            if lock_kept(stim, stop_rise, start_edge):
                kept.append((len(stim.intended) - 1, stop_fall, stim.plans[-1][0]))
                stim.start_edges[-1] = stop_fall
                stim.plans[-1] = None
        stop_rise = edges[-1][1] if pulses[BACK_TO_BACK_STOP] == 0 else None
        stop_fall = edges[-1][0]
    stim.idle(2 * OS)
    return stim, behind, kept


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def back_to_back_stop_pulses(dut):
    """cp_rx_late_stop (changed) and cp_rx_next_edge (start edge before S)
    at 8x, spec 4.3 and 4.4, target 3: 8N1 frames 0x11, 0xFF, 0x7E, 0xA5
    and random bytes back to back, each with a low pulse under two ticks on
    the three tick samples that end at its first stop sample tick, and the
    frame behind it with a second pulse three ticks before a sample tick (in
    a bit of the other level than the bit before it, or in the stop bit) or
    on a data bit's own three tick samples (BACK_TO_BACK_FRAMES). Idle
    ticks, a quarter bit at most, go ahead of a frame only where the tick
    grid would make a pulse two periods or longer. Every frame as sent, no flags. At 16x the high
    run after each stop pulse, five tick samples or more, frees the edge
    lock: every frame has the timestamp of its own start edge. At 8x a high
    run of under three tick samples keeps it: the frame behind has the stop
    pulse's edge as its timestamp (spec 4.4); that edge lies before the
    last stop sample tick S with the line high on the tick after S, so the
    samples follow the next edge, the frame's own start edge on a high
    filtered line, and are placed for its first low tick sample (spec 4.3).
    At P = 3.3 and at 115,200 baud, against the model in every cycle, the
    bytes sent and the timestamps, the stop decision cycles of the frames on
    their own edge from the tick grid and, at 8x, the first stop sample tick
    of the others where spec 4.3 places them."""
    rng = random.Random("uart-rx-back-to-back-stop-pulses")
    await start(dut)
    freed = placed = 0
    for (grid, acc_w, baud_inc), randoms in zip(STOP_GRIDS[OS], BACK_TO_BACK_RANDOM):
        stim, behind, kept = back_to_back_stimulus(rng, acc_w, baud_inc, randoms)
        label = f"back-to-back stop pulses, {grid}"
        if OS == 16:
            # Spec 4.4: a high run over three tick samples and one clock more.
            assert all(high >= 4 for *_, high in behind), f"{label}: high runs {behind}"
        # At 8x the case meant: start edges after a high run the lock keeps.
        short = sum(1 for *_, high in behind if high < 3)
        assert OS == 16 and not kept or OS == 8 and short >= 3 and len(kept) >= short, \
            f"{label}: high runs {behind}"
        exp, seen = await run_stop_case(dut, stim, label, f"back-to-back-{grid}")
        placed += check_stop_decisions(exp, stim, label, seen)
        if OS == 8:
            offsets = check_placements(exp, stim, label, [
                (index, edge, first_low, (0,), None) for index, edge, first_low in kept])
            dut._log.info("%s: frames on a stop pulse's edge placed (offset, est) %s", label,
                          offsets)
        assert not any(f.parity_err or f.framing_err or f.brk for f in exp.frames), label
        dut._log.info("%s: %d frames, %d behind a stop pulse (data, second pulse, idle ticks, "
                      "high tick samples before the start edge): %s", label, len(exp.frames),
                      len(behind), behind)
        freed += short
    dut._log.info("back-to-back stop pulses: %d frames placed on the tick grid, %d start edges "
                  "after a high run under three tick samples", placed, freed)
    if OS == 8:
        dut._log.info("cover: cp_rx_late_stop (changed), cp_rx_next_edge (start edge before S)")


# ---------------------------------------------------------- next edges at 8x
# Pulses of the next-edge cases, per bit position: (first tick sample of
# the bit, tick samples), the other level from the clock of the first
# through the clock of the last; (first, tick samples, AFTER_TICK): from
# the clock after the tick before the first instead; 0 tick samples: on the
# one clock after the first's, sampled by no tick. Spec 4.3 places an 8x
# frame for its start edge, or for the next edge (the first falling edge
# after it on a high filtered line, which the edge lock keeps out of the
# register) by where the start edge lies against the last stop sample tick
# S of the frame before.
AFTER_TICK = "after_tick"
# The stop bit's sample tick at 8x is its tick sample 6 (spec 4.3's timing
# table): a low pulse on the three tick samples that end there.
STOP_PULSE_TO_S = (OS // 2 + 2 - 2, 3)


def grid_frame(stim, data, pulses=None, start_at=None, placed=True):
    """One 8N1 frame under stim.cfg with ``pulses`` {bit position: pulse as
    above}; ``start_at``: the cycle in which sync_i falls for the start bit;
    ``placed``: check_stop_decisions places it from its first low tick
    sample (a clean start). Returns (the start edge's cycle, its first low
    tick sample, [(first cycle of each pulse, first cycle after it)] in bit
    order)."""
    cfg = stim.cfg
    assert cfg.data_bits == 8 and cfg.parity == PAR_NONE and not cfg.two_stop
    bits = [0] + [(data >> k) & 1 for k in range(8)] + [1]
    first_low = stim.position
    for position, bit in enumerate(bits):
        stim.hold(bit, OS, start_at if position == 0 else None)
    start_edge = [cycle for cycle, level in stim.sync if level == 0 and cycle <= stim._tick(
        first_low)][-1]
    spans = []
    for position, pulse in sorted((pulses or {}).items()):
        begin, end = pulse_span(stim, first_low + OS * position, pulse)
        assert begin > start_edge and all(begin != c and end != c for c, _ in stim.sync)
        stim.sync += [(begin, 1 - bits[position]), (end, bits[position])]
        spans.append((begin, end))
    stim.sync.sort(key=lambda item: item[0])
    stim.start_edges.append(start_edge)
    stim.intended.append((data, "ok"))
    stim.plans.append(stim._plan(first_low, 1) if placed else None)
    return start_edge, first_low, spans


def pulse_span(stim, base, pulse):
    """(first cycle, first cycle after) of ``pulse`` in the bit whose first
    tick sample is ``base``."""
    first, count = pulse[:2]
    if not count:
        begin = stim._tick(base + first) + 1
        assert begin + 1 < stim._tick(base + first + 1), "no room for a one-clock pulse"
        return begin, begin + 1
    if pulse[2:] == (AFTER_TICK,):
        begin = stim._tick(base + first - 1) + 1
    else:
        begin = stim._tick(base + first)
    return begin, stim._tick(base + first + count - 1) + 1


def lock_kept(stim, rise, fall):
    """Spec 4.4: a high run of sync_i from cycle ``rise`` to ``fall`` - 1
    keeps the edge lock unless it holds three tick samples and one clock
    more, before the first of them or after the third."""
    inside = [tick for tick in stim.ticks if rise <= tick < fall][:3]
    return len(inside) < 3 or (rise == inside[0] and inside[2] == fall - 1)


def spec_placement(stim, exp, ts_edge, with_shift=False):
    """Spec 4.3's placement table at 8x for the frame whose start edge (the
    edge register's) falls in cycle ``ts_edge``, from the inputs driven and
    the stop sample ticks of the model's frames: H the first cycle from
    there in HUNT with line_i low or that starts a frame on a high line_i
    (a long start, "Long start": its HUNT->START cycle), E the last tick
    before H, A the first tick at or after the start edge, whatever it
    samples, B the one at or after the next edge (the first fall of sync_i
    after the start edge with line_i high) if on E or before, else A; S the
    stop reference tick of the frame before (its last stop sample tick less
    its shift, the ticks by which its own samples lie after its Z). Y and
    Z: B and B for A before S (in DATA, PARITY or a stop bit) with sync_i
    high on S or the tick after it; min(B, A + 2) and A for A before S
    otherwise, on S or on the tick after it; A and A for A later; A and B
    at most seven ticks before E (the 3-bit ages). A long start has no
    table of Y and no bounds ("Which edge Y is"): it is placed for B
    (lbase = next_age, E - B), shift 0, except that one with lbase 2 and
    age 7 (E - A) keeps A in reserve, and a re-qualification on tick B + 6
    that reads 1 at its tick (vote_at) places it for A. Returns (max(Y,
    min(E - 4, Z + 2)), the tick index the samples are placed for, or that
    of a long start; est, its distance from E, the ticks from that edge to
    E for a long start: its base, or 7 for one placed for A). ``with_shift``:
    the shift (the placed tick less the bound) as a third value."""
    if ts_edge not in exp.placements:
        exp.placements[ts_edge] = _spec_placement(stim, exp, ts_edge)
    return exp.placements[ts_edge] if with_shift else exp.placements[ts_edge][:2]


def vote_at(exp, stim, index):
    """Spec 4.3's sample value on tick ``index`` at 8x ("Sampling at
    OVERSAMPLE = 8") from the inputs: the majority of the five tick samples
    ending there, overturned for a bare run (exactly three votes of the
    majority, consecutive, the clock sample before the first of them not of
    that level and, for a run that does not end on this tick, the clock
    sample after its last not either); 0 or 1, or None for a bare run of
    the newest three, which the next clock sample decides."""
    ticks = [stim.ticks[index - 4 + k] for k in range(5)]
    votes = [exp.sync[t] for t in ticks]
    before = [exp.sync[t - 1] for t in ticks[:3]]
    after = [exp.sync[t + 1] for t in ticks[2:4]]
    value = int(sum(votes) >= 3)
    places = [k for k, vote in enumerate(votes) if vote == value]
    if len(places) == 3 and places[2] - places[0] == 2 and before[places[0]] != value:
        if places[0] == 2:
            return None
        if after[places[0]] != value:
            return 1 - value
    return value


def _spec_placement(stim, exp, ts_edge):
    ticks = stim.ticks
    start = next(c for c in range(ts_edge, exp.end) if exp.state_at(c) == HUNT and (
        not exp.line[c] or exp.state_at(c + 1) in (START, DATA)))
    long_start = exp.line[start] == 1
    last = bisect_left(ticks, start) - 1

    def first_tick(cycle):
        return bisect_left(ticks, cycle)

    first_a = first_tick(ts_edge)
    falls = [c for c in range(ts_edge + 1, start)
             if not exp.sync[c] and exp.sync[c - 1] and exp.line[c]]
    first_b = first_tick(falls[0]) if falls and first_tick(falls[0]) <= last else first_a
    if long_start:
        placed = first_b
        if last - first_b == 2 and last - first_a == 7 and vote_at(exp, stim, first_b + 6) == 1:
            placed = first_a
        return placed, last - placed, 0
    stops = []
    before = [f for f in exp.frames if f.start_cycle < start]
    if before:
        # the frame before: its last stop sample tick less its shift
        frame = max(before, key=lambda f: f.start_cycle)
        _, _, shift = spec_placement(stim, exp, frame.edge_cycle, with_shift=True)
        stops.append(bisect_left(ticks, frame.stop_tick_cycle) + OS * frame.cfg.two_stop - shift)
    if first_a in stops or first_a - 1 in stops:
        follow, bound = min(first_b, first_a + 2), first_a
    elif exp.state_at(ticks[first_a]) in (DATA, PARITY, STOP1, STOP2):
        stop = max(index for index in stops if index <= last)
        high = exp.sync[ticks[stop]] or (stop + 1 <= last and exp.sync[ticks[stop + 1]])
        follow, bound = (first_b, first_b) if high else (min(first_b, first_a + 2), first_a)
    else:
        follow, bound = first_a, first_a
    follow, bound = max(follow, last - 7), max(bound, last - 7)
    placed = max(follow, min(last - 4, bound + 2))
    return placed, last - placed, placed - bound


def check_placements(exp, stim, label, cases):
    """At 8x, each frame of ``cases`` [(frame index, its timestamp's edge,
    its reference tick (its first low tick sample, or its start edge's
    first tick), offsets allowed, est values allowed or None)] has its
    first stop sample tick where spec_placement puts it, at an offset from
    its reference tick and an est among those allowed. Returns [(offset,
    est)]."""
    out = []
    for index, ts_edge, first_low, offsets, ests in cases:
        placed, est = spec_placement(stim, exp, ts_edge)
        frame = exp.frames[index]
        where = f"{label}: frame {index}"
        assert placed - first_low in offsets and (ests is None or est in ests), \
            f"{where}: placed {placed - first_low} ticks from its reference tick, est {est}"
        stop_position = 1 + frame.cfg.data_bits + (frame.cfg.parity != PAR_NONE)
        stop_tick = stim.ticks[placed + OS * stop_position + OS // 2 + 2]
        assert frame.stop_tick_cycle == stop_tick, \
            f"{where}: model stop tick {frame.stop_tick_cycle}, spec {stop_tick}"
        out.append((placed - first_low, est))
    return out


def align_short_pulses(stim, period, frames):
    """Idle ticks until, for ``frames`` [(frame offset in ticks from now,
    bit position, pulse)] of pulses, every pulse on two tick samples or more
    is under two tick periods: its clock samples less one under 2P (spec
    4.2, "Pulses under two ticks")."""
    for _ in range(4 * OS):
        spans = [pulse_span(stim, stim.position + at + OS * position, pulse)
                 for at, position, pulse in frames if pulse[1] >= 2]
        if all(end - begin - 1 < 2 * period for begin, end in spans):
            return
        stim.idle(1)
    raise AssertionError(f"no tick grid phase puts the pulses {frames} under 2P")


def behind_stop_pulse(stim, period, stop_pulse, data, own, label, first_data=None):
    """A frame with ``first_data`` (else a random byte with its last data
    bit high) whose stop bit holds ``stop_pulse``, and right behind it (no
    idle) the frame ``data`` with the pulses ``own``;
    at 8x the edge lock keeps the high run between them, so that the stop
    pulse's edge is the frame's start edge (spec 4.4). Returns (the frame's
    index, its timestamp's edge, its first low tick sample)."""
    align_short_pulses(stim, period, [(0, 9, stop_pulse)] + [
        (10 * OS, position, pulse) for position, pulse in own.items()])
    if first_data is None:
        first_data = stim.rng.getrandbits(8) | 0x80
    _, _, [(stop_fall, stop_rise)] = grid_frame(stim, first_data, {9: stop_pulse})
    own_edge, first_low, _ = grid_frame(stim, data, own, placed=False)
    if lock_kept(stim, stop_rise, own_edge):
        stim.start_edges[-1] = stop_fall
    else:
        assert OS == 16, f"{label}: the lock released before {data:#x}"
    return len(stim.intended) - 1, stim.start_edges[-1], first_low


def grid_stimulus(rng, acc_w, baud_inc):
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
    stim.idle(2 * OS)
    return stim


async def run_next_edge_case(dut, stim, label, seed):
    """Model run, the frames against the bytes sent and their timestamps,
    every output against the model in every cycle, the clean frames' stop
    decisions from the tick grid; returns the expectation."""
    exp, seen = await run_stop_case(dut, stim, label, seed)
    check_stop_decisions(exp, stim, label, seen)
    assert not exp.false_starts, f"{label}: false starts {exp.false_starts}"
    return exp


async def run_next_edge_grids(dut, rng, add_frames, name, seed, placed_what, log_bytes=False,
                              after_run=None, grids=None):
    """Per tick grid of ``grids`` (else STOP_GRIDS): a stimulus from
    grid_stimulus with the frames ``add_frames(stim, period, grid)`` adds,
    which returns their check_placements cases; run_next_edge_case on it as
    "``name``, grid" with the seed "``seed``-grid"; at 8x check_placements
    on those cases, logged as the placements of ``placed_what``; with
    ``log_bytes`` the bytes of the model's frames logged; ``after_run(exp,
    stim, label)``, if given, checks more."""
    for grid, acc_w, baud_inc in grids or STOP_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        stim = grid_stimulus(rng, acc_w, baud_inc)
        cases = add_frames(stim, period, grid)
        label = f"{name}, {grid}"
        exp = await run_next_edge_case(dut, stim, label, f"{seed}-{grid}")
        if OS == 8:
            placed = check_placements(exp, stim, label, cases)
            dut._log.info("%s: %s placed (offset, est) %s", label, placed_what, placed)
        if log_bytes:
            dut._log.info("%s: %s", label, [hex(f.data) for f in exp.frames])
        if after_run is not None:
            after_run(exp, stim, label)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def stop_pulse_then_data_pulse(dut):
    """cp_rx_next_edge (start edge before S), spec 4.3 and 4.4, target 3:
    8N1 0x5A with a low pulse under two ticks on the three tick samples
    that end at its first stop sample tick S, then 0xA5 right behind it (no
    idle) with a low pulse under two ticks on the three tick samples of its
    data bit 0 from the one after that bit's first (one tick after its
    edge; at 16x from the third). At 8x one high tick sample lies between
    the stop pulse and 0xA5's start edge, which the edge lock keeps: the
    stop pulse's edge is 0xA5's timestamp; it lies before S with the line
    high on the tick after S, so 0xA5's samples follow the next edge, its
    own start edge on a high filtered line, and are placed for its first
    low tick sample, where the data pulse leaves the bit's level on the
    votes around it. At 16x the high run after the stop pulse frees the
    lock. Both bytes as sent, at 115,200 baud (pulses of 109 clock samples
    at 8x) and at P = 3.3 (7), twice each. Against the model in every
    cycle, the bytes sent and the timestamps, 0x5A's stop decisions from
    the tick grid and, at 8x, 0xA5's first stop sample tick where spec 4.3
    places it."""
    rng = random.Random("uart-rx-stop-pulse-then-data-pulse")
    await start(dut)
    # At 16x one tick later: at P = 3.3 no phase of the tick grid puts both
    # pulses under 2P at the distance of the second tick sample.
    data_pulse = (1 if OS == 8 else 2, 3)

    def add_frames(stim, period, grid):
        cases = []
        for _ in range(2):
            index, edge, first_low = behind_stop_pulse(stim, period, STOP_PULSE_TO_S, 0xA5,
                                                       {1: data_pulse}, grid, 0x5A)
            cases.append((index, edge, first_low, (0,), None))
            stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "stop pulse then data pulse",
                              "stop-then-data", "0xA5", log_bytes=True)
    if OS == 8:
        dut._log.info("cover: cp_rx_next_edge (start edge before S)")


# Frames right behind a stop pulse that leaves the filter's count short:
# (stop pulse, byte, its own pulses, est, offset from its first low tick
# sample). On the stop bit's tick samples 5 to 7 (S - 1 to S + 1): the
# start edge before S, the line low on S and on the tick after it, so the
# samples follow the next edge but at most two ticks after the start edge,
# one tick before the frame's own first low sample; the filter flips on
# that sample (est 1). On samples 5 and 6 (S - 1 and S): the line high on
# the tick after S, the samples follow the next edge; the filter flips on
# the second low sample (est 1).
NEGATIVE_LEAD_SHAPES = [((OS - 3, 3), 0x3C, {3: (2, 3)}, 1, -1), ((OS - 3, 2), 0xC3, {}, 1, 0)]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def negative_lead_behind_stop_pulse(dut):
    """cp_rx_negative_lead (behind a stop pulse) and cp_rx_next_edge (start
    edge before S), spec 4.3 and 4.4: an 8N1 frame whose stop bit ends in a
    low pulse under two ticks on its last three tick samples, from the clock
    of the first through the clock of the last, the next frame right behind
    it (its start edge a clock or more after the pulse) with a low pulse of
    its own on tick samples 2 to 4 of its data bit 2; then one whose pulse
    lies on the two tick samples before its last, the next frame right
    behind (NEGATIVE_LEAD_SHAPES). The edge lock keeps the high run after
    each pulse (no or one tick sample): the pulse's edge is the timestamp of
    the frame behind. At 8x the pulse leaves the filter so short that it
    flips on that frame's first or second low tick sample: est 1 (lead -1),
    the samples placed one tick before its own first low tick sample for
    the first shape (the placement table's second row), for it for the
    second, where its data pulse still leaves the bit's level on the votes.
    Every frame as sent, at both tick periods of STOP_GRIDS, against the
    model in every cycle, the bytes sent and the timestamps, the clean
    frames' stop decisions from the tick grid and, at 8x, the frames behind
    where spec 4.3 places them with those estimates."""
    rng = random.Random("uart-rx-negative-lead-behind-stop-pulse")
    await start(dut)

    def add_frames(stim, period, grid):
        cases = []
        for stop_pulse, data, own, est, offset in NEGATIVE_LEAD_SHAPES:
            align_short_pulses(stim, period, [(0, 9, stop_pulse)] + [
                (10 * OS, position, pulse) for position, pulse in own.items()])
            _, _, [(stop_fall, stop_rise)] = grid_frame(stim, rng.getrandbits(8) | 0x80,
                                                        {9: stop_pulse})
            # the start edge a clock or more after the pulse's end
            start_at = rng.randint(max(stop_rise, stim._tick(stim.position - 1)) + 1,
                                   stim._tick(stim.position))
            own_edge, first_low, _ = grid_frame(stim, data, own, start_at, placed=False)
            assert lock_kept(stim, stop_rise, own_edge), f"{grid}: the lock released"
            stim.start_edges[-1] = stop_fall
            cases.append((len(stim.intended) - 1, stop_fall, first_low, (offset,), (est,)))
            stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "negative lead behind a stop pulse",
                              "negative-lead", "frames behind")
    if OS == 8:
        dut._log.info("cover: cp_rx_negative_lead (behind a stop pulse), "
                      "cp_rx_next_edge (start edge before S)")


# Start edges on S or the tick after it (spec 4.3's second row): (stop
# pulse, byte behind, its own pulses, est). On the stop bit's tick samples
# 6 and 7 (S and the tick after it), the byte behind with a low pulse on
# samples 2 to 4 of its data bit 1: the filter flips on its first low
# sample (est 0, lead -2). On sample 6 alone, the byte behind with a high
# pulse on samples 1 and 2 of its start bit, which delays the flip five
# ticks: placed no later than two ticks after the start edge (est 5). On
# sample 7 alone (the tick after S): the filter flips on the second low
# sample (est 1). Each placed for the frame's own first low tick sample,
# two ticks after the start edge.
ON_STOP_SAMPLE_SHAPES = [((OS // 2 + 2, 2), 0x96, {2: (2, 3)}, 0),
                         ((OS // 2 + 2, 1), 0x69, {0: (1, 2)}, 5),
                         ((OS // 2 + 3, 1), 0x5A, {}, 1)]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def start_edge_on_stop_sample(dut):
    """cp_rx_next_edge (start edge on S or the tick after it) and
    cp_rx_negative_lead (behind a stop pulse), spec 4.3 and 4.4, target 3:
    8N1 frames whose stop bit holds a low pulse under two ticks covering its
    stop sample tick S, or the tick after it, from the clock of its first
    tick sample through the clock of its last, with the next frame right
    behind (ON_STOP_SAMPLE_SHAPES). At 8x the edge lock keeps the high run
    between them: the pulse's edge is the timestamp of the frame behind; it
    lies on S or the tick after it, so the samples follow the next edge, the
    frame's own start edge, but no later than two ticks after the start
    edge, and are placed for its own first low tick sample with est 0, 5
    and 1. Every frame as sent, twice each at both tick periods of
    STOP_GRIDS, against the model in every cycle, the bytes sent and the
    timestamps, the clean frames' stop decisions from the tick grid and, at
    8x, the frames behind where spec 4.3 places them with those estimates."""
    rng = random.Random("uart-rx-start-edge-on-stop-sample")
    await start(dut)

    def add_frames(stim, period, grid):
        cases = []
        for _ in range(2):
            for stop_pulse, data, own, est in ON_STOP_SAMPLE_SHAPES:
                index, edge, first_low = behind_stop_pulse(stim, period, stop_pulse, data, own,
                                                           grid)
                cases.append((index, edge, first_low, (0,), (est,)))
                stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "start edge on the stop sample",
                              "on-stop-sample", "frames behind")
    if OS == 8:
        dut._log.info("cover: cp_rx_next_edge (start edge on S or the tick after it), "
                      "cp_rx_negative_lead (behind a stop pulse)")


# High pulses early in a start bit: (pulse in the start bit as in
# grid_frame, whether the start edge falls on the clock of the first low
# tick sample). One clock high right after the third low tick sample of a
# start edge on a tick's clock comes while the filter's flip waits for that
# clock, which abandons it; after the flip a pulse is no next edge. Spec
# 4.3 places a frame on a clean line for its start edge, later when the
# flip comes more than four ticks after it, but no more than two ticks
# later; behind a low pulse that ends on the previous frame's stop sample
# tick for its own start edge, the next edge, with the same two-tick limit.
START_BIT_PULSES = [((1, 3), False), ((1, 2), False), ((1, 1), False), ((2, 1), False),
                    ((2, 0), True), ((3, 3), False)]
START_PULSE_OFFSETS = (0, 1, 2)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def high_pulse_early_in_start_bit(dut):
    """cp_rx_next_edge (start edge before S), spec 4.3 and 4.4, target 3:
    8N1 frames whose start bit holds a high pulse under two ticks after one
    to three low tick samples (on one to three tick samples, or, with the
    start edge on a tick's clock, on the one clock after the third low one:
    START_BIT_PULSES) on an idle line, and those on one or two tick samples
    right behind a frame whose stop bit ends in a low pulse on the three
    tick samples that end at its stop sample tick. The pulse's falling end
    comes with the filtered line still high, a next edge, but the edge lock
    holds: the timestamp stays at the start edge (behind the stop pulse, at
    the stop pulse's edge). At 8x the samples are placed within two ticks
    after the frame's own first low tick sample (spec 4.3, margins). Every
    frame as sent, at both tick periods of STOP_GRIDS, against the model in
    every cycle, the bytes sent and the timestamps and, at 8x, each frame's
    first stop sample tick where spec 4.3 places it."""
    rng = random.Random("uart-rx-high-pulse-early-in-start-bit")
    await start(dut)

    def add_frames(stim, period, grid):
        cases = []
        for pulse, on_tick in START_BIT_PULSES:
            align_short_pulses(stim, period, [(0, 0, pulse)])
            start_at = stim._tick(stim.position) if on_tick else None
            own_edge, first_low, _ = grid_frame(stim, rng.getrandbits(8), {0: pulse}, start_at,
                                                placed=False)
            cases.append((len(stim.intended) - 1, own_edge, first_low, START_PULSE_OFFSETS, None))
            stim.idle(2 * OS)
        # behind a stop pulse those under three tick samples: no phase of the
        # tick grid at P = 3.3 puts two three-sample pulses this close under 2P
        for pulse, on_tick in START_BIT_PULSES:
            if on_tick or pulse[1] == 3:
                continue
            index, edge, first_low = behind_stop_pulse(stim, period, STOP_PULSE_TO_S,
                                                       rng.getrandbits(8), {0: pulse}, grid)
            cases.append((index, edge, first_low, START_PULSE_OFFSETS, None))
            stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "high pulse early in the start bit",
                              "start-pulse", "frames")
    if OS == 8:
        dut._log.info("cover: cp_rx_next_edge (start edge before S)")


# A start edge on the clock of a tick sample and a high pulse from the clock
# after its third low tick sample through its fifth: the filter's flip,
# waiting for that clock, is abandoned, and the pulse delays it to the
# eighth low tick sample, five ticks late (spec 4.2).
FLIP_FIVE_LATE_PULSE = (3, 2, AFTER_TICK)
FLIP_FIVE_LATE_FRAMES = (0x00, 0xFF, 0x55, 0xAA)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def start_pulse_delays_flip_five_ticks(dut):
    """cp_rx_next_edge (est 5), spec 4.2 and 4.3, target 3: 8N1 frames
    FLIP_FIVE_LATE_FRAMES on an idle line, each with its start edge on the
    clock of its first low tick sample and a high pulse under two ticks
    from the clock after its third low tick sample through its fifth
    (FLIP_FIVE_LATE_PULSE), which delays the filter's flip five ticks. At
    8x est is 5 (lead 3, START begins at HALF-1) and the samples are placed
    two ticks after the frame's first low tick sample, no later; there the
    tick grid phase keeps the low run before the pulse (three tick samples,
    from the first one's clock through the third one's) under two tick
    periods, so that it is not long (spec 4.6) and no long start (spec 4.3)
    comes before the flip. Every frame as sent, at both tick periods of
    STOP_GRIDS, against the model in every cycle, the bytes sent and the
    timestamps and, at 8x, each frame's first stop sample tick where spec
    4.3 places it."""
    rng = random.Random("uart-rx-start-pulse-delays-flip-five-ticks")
    await start(dut)

    def add_frames(stim, period, grid):
        cases = []
        for data in FLIP_FIVE_LATE_FRAMES:
            for _ in range(4 * OS):
                align_short_pulses(stim, period, [(0, 0, FLIP_FIVE_LATE_PULSE)])
                # at 8x the low run before the pulse (the first three tick
                # samples from the first one's clock) not long (spec 4.6)
                if OS == 16 or not run_is_long(stim, stim._tick(stim.position),
                                               stim._tick(stim.position + 2)):
                    break
                stim.idle(1)
            own_edge, first_low, _ = grid_frame(stim, data, {0: FLIP_FIVE_LATE_PULSE},
                                                stim._tick(stim.position), placed=False)
            cases.append((len(stim.intended) - 1, own_edge, first_low, (2,), (5,)))
            stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "start pulse delays the flip five ticks",
                              "flip-five-late", "frames")
    if OS == 8:
        dut._log.info("cover: cp_rx_next_edge (est 5)")


# ------------------------------------------------ stop sets at 8x (spec 4.3)
# Builders shared by the stop-set, first-tick and vote cases below: frames
# of given levels with an exact number of tick samples per bit and pulses
# placed against the ticks, and spec 4.4's edge register from the inputs
# driven.


def frame_bits(cfg, data):
    """The levels of one frame under ``cfg``, the start bit first."""
    bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
    if cfg.parity != PAR_NONE:
        bits.append(parity_bit(data, cfg.parity))
    return bits + [1] * (1 + cfg.two_stop)


def change_cycle(stim, latest=None, late=False):
    """A random cycle for a change of sync_i ahead of the next tick sample:
    after the last covered tick (with ``late`` a clock later, so that the
    clock after that tick keeps the old level) and after the last change;
    at the next tick at the latest, or at ``latest``."""
    low = stim._tick(stim.position - 1) + 1 + int(late)
    if stim.sync:
        low = max(low, stim.sync[-1][0] + 1)
    high = stim._tick(stim.position) if latest is None else latest
    assert low <= high, f"no cycle for a change in {low}..{high}"
    return stim.rng.randint(low, high)


def tick_frame(stim, bits, lengths, pulses=None, start_at=None, late=()):
    """One frame of the levels ``bits`` (the start bit first) on a high line,
    bit k holding ``lengths[k]`` tick samples. ``pulses`` {bit position:
    (first, count, span)}: the other level on the bit's tick samples first
    .. first + count - 1; span "ticks": from the clock of the first through
    the clock of the last (under 2P where those ticks lie under 2P apart;
    on the bit's first tick sample after a bit of the other level, the
    bit's own level comes on a clock before it); span "to_next": from a
    clock after the tick before the first through the clock before the
    tick after the last, under 2P. ``start_at``: the cycle in which sync_i
    falls for the start bit; ``late``: bit positions whose change comes two
    clocks or more after the tick before it. Returns the start edge's
    cycle."""
    assert stim.level == 1 and len(bits) == len(lengths)
    pulses = pulses or {}
    period = stim.acc.modulus / stim.acc.inc
    edge = None
    for position, (bit, length) in enumerate(zip(bits, lengths)):
        first, count, span = pulses.get(position, (length, 0, None))
        if bit != stim.level:
            if position == 0 and start_at is not None:
                at = start_at
                assert stim._tick(stim.position - 1) < at <= stim._tick(stim.position)
                assert not stim.sync or at > stim.sync[-1][0]
            elif first == 0 and span == "ticks":
                at = change_cycle(stim, stim._tick(stim.position) - 1, position in late)
            else:
                at = change_cycle(stim, late=position in late)
            stim.sync.append((at, bit))
            stim.level = bit
            if position == 0:
                edge = at
        stim.hold(bit, first)
        if count:
            last = stim._tick(stim.position + count - 1)
            if span == "ticks":
                rise, fall = stim._tick(stim.position), last + 1
            else:
                fall = stim._tick(stim.position + count)
                # fall - 1 - rise < 2P
                earliest = max(stim._tick(stim.position - 1) + 1, stim.sync[-1][0] + 1,
                               int(fall - 1 - 2 * period) + 1)
                rise = stim.rng.randint(earliest, stim._tick(stim.position))
            assert rise > stim.sync[-1][0] and fall - 1 - rise < 2 * period
            stim.sync += [(rise, 1 - bit), (fall, bit)]
            stim.hold(bit, count)
            stim.hold(bit, length - first - count)
    stim._tick(stim.position)
    return edge


def spec_edge_loads(exp):
    """Spec 4.4 from the inputs driven and the model's set cycles: the cycles
    in which the edge register loads, on a falling edge of sync_i while
    edge_lock is 0 or in a set cycle. A load sets edge_lock; a high run the
    filter passes (three tick samples and one clock more, before the first
    or after the third) or a set clears it."""
    loads = []
    lock, high, early, prev = 0, 3, 1, 1
    for cycle in range(exp.end):
        sync, tick, set_now = exp.sync[cycle], exp.tick[cycle], exp.filt_set[cycle]
        load = prev and not sync and (not lock or set_now)
        passed = sync and (high == 3 or (tick and high == 2 and early))
        lock = 1 if load else 0 if passed or set_now else lock
        if tick and sync and not high:
            early = prev
        high = 0 if not sync else min(high + 1, 3) if tick else high
        if load:
            loads.append(cycle)
        prev = sync
    return loads


def check_lock_timestamps(exp, label, cases):
    """Spec 4.4: each frame of ``cases`` [(frame index, its own start edge's
    cycle)] carries the edge register's last load before its HUNT->START
    cycle (spec_edge_loads). Returns [whether that load is its own edge]."""
    loads = spec_edge_loads(exp)
    own = []
    for index, edge in cases:
        frame = exp.frames[index]
        want = max(c for c in loads if c < frame.start_cycle)
        assert frame.edge_cycle == want and frame.ts == ts_of(want), \
            f"{label}: frame {index} edge {frame.edge_cycle} ts {frame.ts:#x}, spec 4.4 {want}"
        own.append(want == edge)
    return own


def zero_before_stop(rng, cfg):
    """Random nonzero data whose bit before the stop bit is 0: data bit 7
    without parity, the parity bit with it."""
    while True:
        data = rng.getrandbits(cfg.data_bits)
        if data and frame_bits(cfg, data)[-2] == 0:
            return data


def stop_set_pair(stim, period, stop_len, position, own=None, edge_early=False, data=None,
                  data_behind=None, tick_after_s=False):
    """Frame A under stim.cfg (one stop bit), its bit before the stop bit 0,
    its stop bit ``stop_len`` tick samples with a low pulse on its tick
    samples ``position`` .. ``position`` + 2 from the clock of the first
    through the clock of the third, and right behind it frame B: its start
    edge on the first clock after A's last tick sample with
    ``edge_early``, else on a random clock up to B's first tick sample; with
    ``own`` (a bit position) a pulse of the other level on three tick
    samples of that bit of B, a random choice of those from samples 1..3
    to OS-4..OS-2 that lie under 2P. Idle ticks go first until A's pulse
    lies under 2P and such a choice exists, there is a clock of the stop
    bit's level before a pulse on its first tick sample and after one on
    its last, and, with ``tick_after_s``, the cycle after A's stop sample
    tick is a tick (and A's HUNT->START cycle none).
    Returns (A's index, B's index, B's start edge, A's stop sample tick
    index)."""
    cfg = stim.cfg
    assert not cfg.two_stop and not (edge_early and position + 3 == stop_len)
    data = zero_before_stop(stim.rng, cfg) if data is None else data
    data_behind = stim.rng.getrandbits(cfg.data_bits) if data_behind is None else data_behind
    bits, bits_behind = frame_bits(cfg, data), frame_bits(cfg, data_behind)
    stop = len(bits) - 1
    assert bits[stop - 1] == 0
    for _ in range(8 * OS):
        first_low = stim.position
        last = first_low + OS * stop + position + 2
        behind = first_low + OS * stop + stop_len
        sample = sample_tick_index(stim, first_low, stop)
        fits = span_under_two_periods(stim, last, period)
        if position == 0:
            fits = fits and stim._tick(last - 2) - stim._tick(last - 3) >= 2
        if position + 3 == stop_len:
            fits = fits and stim._tick(behind) - stim._tick(last) >= 2
        if own is not None:
            firsts = [first for first in range(1, OS - 3) if span_under_two_periods(
                stim, behind + OS * own + first + 2, period)]
            fits = fits and bool(firsts)
        if tick_after_s:
            # and no tick in A's HUNT->START cycle, which would move its
            # samples a tick later (sample_tick_index)
            fits = fits and stim._tick(sample + 1) == stim._tick(sample) + 1 and \
                stim._tick(first_low + 3) != stim._tick(first_low + 2) + 1
        if fits:
            break
        stim.idle(1)
    else:
        raise AssertionError(f"no tick grid phase fits the stop pulse at {position}")
    edge = tick_frame(stim, bits, [OS] * stop + [stop_len], {stop: (position, 3, "ticks")})
    start_at = stim._tick(stim.position - 1) + 1 if edge_early else None
    edge_behind = tick_frame(stim, bits_behind, [OS] * len(bits_behind),
                                None if own is None else
                                {own: (stim.rng.choice(firsts), 3, "ticks")}, start_at)
    stim.intended += [(data, "ok"), (data_behind, "ok")]
    # The frame behind: its timestamp from check_lock_timestamps.
    stim.start_edges += [edge, None]
    stim.plans += [stim._plan(first_low, 1), None]
    return len(stim.intended) - 2, len(stim.intended) - 1, edge_behind, sample


def check_stop_sets(exp, stim, label, pairs):
    """For each pair of stop_set_pair [(A's index, B's index, B's start edge,
    A's stop sample tick index)]: A's stop decision cycle is a set cycle
    exactly at 8x where the glitch filter without sets (spec 4.2, from
    sync_i and the ticks alone: A follows an idle line, so no earlier set
    reaches its bits) is low there; B carries the timestamp spec 4.4 gives.
    Returns per pair (set, B on its own edge, B's edge in the set cycle)."""
    unset = Levels(glitch_filter_run(stim.ticks, stim.sync))
    own = check_lock_timestamps(exp, label, [(behind, edge) for _, behind, edge, _ in pairs])
    out = []
    for (index, _, edge, sample), own_edge in zip(pairs, own):
        decision = stim.ticks[sample] + SETTLE
        want = OS == 8 and not unset.at(decision)
        assert exp.filt_set[decision] == want, \
            f"{label}: frame {index}: model filt_set_o {exp.filt_set[decision]} in its stop " \
            f"decision cycle {decision}, the filter without sets {unset.at(decision)}"
        out.append((want, own_edge, want and edge == decision))
    return out


# Stop-set sweeps: formats whose bit before the stop bit is 0 (data bit 7
# without parity, the parity bit with it), stop bits of OS-1 and OS tick
# samples (seven and eight at 8x).
STOP_SET_FORMATS = (PAR_NONE, PAR_EVEN, PAR_ODD)
# The first pair at each tick period: 0x5A, its stop bit of OS-1 tick samples
# with the pulse on the third to fifth, and 0xA5 right behind it.
STOP_SET_FIRST = (0x5A, 0xA5, 2)


def stop_set_positions(stop_len, long_bits):
    """Pulse positions in a stop bit of ``stop_len`` tick samples: every one
    at 8x; at 16x the first four and the last two, at the long tick period
    of STOP_GRIDS (``long_bits``) 2 and OS-4."""
    if OS == 8:
        return range(stop_len - 2)
    if long_bits:
        return (2, OS - 4)
    return (0, 1, 2, 3, stop_len - 4, stop_len - 3)


def stop_set_stimulus(rng, acc_w, baud_inc, long_bits):
    """A stop_set_pair for every format of STOP_SET_FORMATS (8N1 only with
    ``long_bits``), stop bit of OS-1 and OS tick samples and pulse position
    of stop_set_positions; B without and with a pulse of its own (in a
    random bit), with ``long_bits`` with one behind every odd position,
    and, for the shorter stop bit, without one, with its start edge on the
    first clock after that bit; STOP_SET_FIRST first; two bit times of
    idle line after each pair. Returns (stimulus, pairs, [(stop bit
    length, pulse position)] per pair)."""
    period = (1 << acc_w) / baud_inc
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.idle(2 * OS)
    pairs, shapes = [], []
    for parity in (PAR_NONE,) if long_bits else STOP_SET_FORMATS:
        stim.set_cfg(data_bits=8, parity=parity, two_stop=0)
        for stop_len in (OS - 1, OS):
            for position in stop_set_positions(stop_len, long_bits):
                for with_own in (position % 2 == 1,) if long_bits else (False, True):
                    own = rng.randrange(len(frame_bits(stim.cfg, 0))) if with_own else None
                    early = stop_len == OS - 1 and own is None and position + 3 < stop_len
                    data, behind = (None, None)
                    if (parity, stop_len, position, with_own) == (
                            PAR_NONE, OS - 1, STOP_SET_FIRST[2], False):
                        data, behind = STOP_SET_FIRST[:2]
                    pairs.append(stop_set_pair(stim, period, stop_len, position, own, early,
                                               data, behind))
                    shapes.append((stop_len, position))
                    stim.idle(2 * OS)
    return stim, pairs, shapes


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def stop_set_after_zero_bit(dut):
    """cp_rx_stop_set, spec 4.2 "Set", 4.3 STOP1 and 4.4, target 3: frames
    whose bit before the stop bit is 0 (8N1 with data bit 7 0; 8E1 and 8O1
    with the parity bit 0), their stop bit of OS-1 or OS tick samples
    (seven or eight at 8x) holding a low pulse under two ticks on three
    consecutive tick samples at each position, from the clock of the first
    through the clock of the third, and a random frame right behind each,
    without and with a pulse of the other level on three tick samples of a
    random bit of its own (first 0x5A with the pulse on the third to fifth
    of seven tick samples, and 0xA5). At 8x a pulse on the stop bit's
    tick samples 2 to 4 leaves the filter short of the stop bit's high
    level while the vote reads it high: the completion sets the filter and
    clears the edge lock (filt_set_o), the receiver hunts on a high line,
    and the frame behind is received as sent, on its own start edge, also
    where that edge falls in the set cycle itself. At 8x where the filter
    has passed the high level, and at 16x, nothing is set; 16x runs the same
    stimulus on its first four and last two positions (the long tick period
    on positions 2 and OS-4 only). Every frame as sent, with the timestamp
    spec 4.4 gives; at both tick periods of STOP_GRIDS (at the long one 8N1
    only, every other frame behind with a pulse), against the model in
    every cycle, the stop decisions and the sets from the tick grid and the
    filter without sets."""
    rng = random.Random("uart-rx-stop-set-after-zero-bit")
    await start(dut)
    total = {"pairs": 0, "sets": 0, "own edge": 0, "edge in the set cycle": 0}
    for grid, acc_w, baud_inc in STOP_GRIDS[OS]:
        stim, pairs, shapes = stop_set_stimulus(rng, acc_w, baud_inc,
                                                not grid.startswith("P 3.3"))
        label = f"stop set after a 0 bit, {grid}"
        exp, seen = await run_stop_case(dut, stim, label, f"stop-set-{grid}")
        check_stop_decisions(exp, stim, label, seen)
        assert not any(f.parity_err or f.framing_err or f.brk for f in exp.frames), label
        results = check_stop_sets(exp, stim, label, pairs)
        set_shapes = sorted({shape for shape, (was_set, _, _) in zip(shapes, results) if was_set})
        if OS == 8:
            # The case meant: the pulse on tick samples 2 to 4 after a 0 bit.
            assert {(OS - 1, 2), (OS, 2)} <= set(set_shapes), f"{label}: sets at {set_shapes}"
            assert any(in_set for _, _, in_set in results), f"{label}: no edge in a set cycle"
        dut._log.info("%s: %d pairs, sets at (stop bit tick samples, pulse position) %s, %d "
                      "frames behind on their own edge, %d edges in the set cycle", label,
                      len(pairs), set_shapes, sum(own for _, own, _ in results),
                      sum(in_set for _, _, in_set in results))
        total["pairs"] += len(pairs)
        total["sets"] += sum(was_set for was_set, _, _ in results)
        total["own edge"] += sum(own for _, own, _ in results)
        total["edge in the set cycle"] += sum(in_set for _, _, in_set in results)
    dut._log.info("stop set after a 0 bit: %s", total)
    if OS == 8:
        dut._log.info("cover: cp_rx_stop_set (%d sets)", total["sets"])


# A tick period under two clocks, for ticks on consecutive cycles: a tick in
# the cycle after a stop sample tick, the 8x set cycle.
FAST_GRID = ("P 1.7", 32, 2_526_451_351)
# The shape of STOP_SET_FIRST (8N1, data bit 7 0, a stop bit of OS-1 tick samples with
# a low pulse on its samples 2 to 4, the frame right behind), each with an
# event at its stop decision cycle D (the set cycle at 8x): (case, the frame
# behind with its start edge on the first clock after the stop bit, the bit
# of it with a pulse of its own or None, adopt_i cycles after D, the
# ts_clear_i cycle after D or None). A pulse in the start bit behind an edge
# in D: the load in D sets the edge lock, so the pulse's falling end loads
# nothing.
STOP_SET_EVENTS = [
    ("adopt in D and the cycle after", False, None, (0, 1), None),
    ("clear in D", False, None, (), 0),
    ("clear in D, the edge behind in it", True, None, (), 0),
    ("clear after D, the edge behind in D", True, None, (), 1),
    ("the edge behind in D, a pulse in its start bit", True, 0, (), None),
]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def stop_set_with_tick_adopt_or_clear(dut):
    """cp_rx_stop_set (events in the set cycle), spec 4.2 "Set", 4.3 STOP1,
    2.3 and 4.4: the shape of STOP_SET_FIRST (8N1, data bit 7 0, the stop bit of
    OS-1 tick samples with a low pulse under two ticks on its samples 2 to
    4, the frame right behind), and the stop bit of OS samples and the pulse
    on samples 1 to 3 with it. At a tick period of 1.7 clocks with a tick in
    the cycle after the stop sample tick: at 8x the set cycle holds a tick,
    which steps the filter from the set state. At P = 3.3 with an event at
    the stop decision cycle D (STOP_SET_EVENTS): adopt_i in D and the cycle
    after it holds nothing (the line is high there); ts_clear_i in D drops
    the frame whole, and the frame behind too where its start edge falls in
    D, which at 8x is the set cycle, whose falling edge loads the edge
    register; ts_clear_i in the cycle after D keeps the completed frame
    (taken at once) and drops the frame behind whose edge loaded in D; a
    high pulse in the start bit of a frame whose edge loaded in D leaves
    its timestamp at that edge (the load sets the edge lock).
    Outcomes fixed by spec 4.4 from the edge loads (spec_edge_loads) and the
    cases; every frame kept as sent, with its timestamp, against the model
    in every cycle. The same stimuli at 16x (at 1.7 clocks without the tick
    after the stop sample tick, which means nothing there), where nothing is
    set."""
    rng = random.Random("uart-rx-stop-set-events")
    await start(dut)
    grid, acc_w, baud_inc = FAST_GRID
    period = (1 << acc_w) / baud_inc
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
    stim.idle(2 * OS)
    pairs = []
    for stop_len, position in ((OS - 1, 2), (OS, 2), (OS - 1, 1)):
        pairs.append(stop_set_pair(stim, period, stop_len, position, tick_after_s=OS == 8))
        stim.idle(2 * OS)
    label = f"stop set with a tick, {grid}"
    exp, seen = await run_stop_case(dut, stim, label, "stop-set-tick")
    check_stop_decisions(exp, stim, label, seen)
    results = check_stop_sets(exp, stim, label, pairs)
    set_ticks = [c for c in exp.set_cycles if exp.tick[c]]
    assert OS == 16 or set_ticks, f"{label}: no set cycle with a tick, sets {exp.set_cycles}"
    dut._log.info("%s: sets %s, with a tick %s; frames behind on their own edge %s", label,
                  exp.set_cycles, set_ticks, [own for _, own, _ in results])

    grid, acc_w, baud_inc = STOP_GRIDS[OS][1]
    label = f"stop set with an adoption or a clear, {grid}"
    period = (1 << acc_w) / baud_inc
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
    stim.idle(2 * OS)
    pairs = []
    for _, early, own, _, _ in STOP_SET_EVENTS:
        pairs.append(stop_set_pair(stim, period, OS - 1, 2, own, early))
        stim.idle(2 * OS)
    plain = stim.build(random.Random("stop-set-events-plain"))
    loads = spec_edge_loads(plain)
    clears, force_ready, want = [], {}, {}
    for (name, early, own, adopts, clear), (index, behind, edge, sample) in zip(
            STOP_SET_EVENTS, pairs):
        decision = stim.ticks[sample] + SETTLE
        assert plain.frames[index].done_cycle == decision, (label, name)
        # The case meant: at 8x the set cycle, whose falling edge loads, and
        # a start-bit pulse whose falling end does not.
        assert OS == 16 or plain.filt_set[decision] and (not early or decision in loads), \
            (label, name)
        if own is not None:
            start_bit_end = stim.ticks[bisect_left(stim.ticks, edge) + OS - 1]
            falls = [c for c in range(edge + 1, start_bit_end) if plain.sync[c - 1] >
                     plain.sync[c]]
            assert falls and not set(falls) & set(loads), (label, name, falls)
        stim.adopts |= {decision + offset for offset in adopts}
        if clear is None:
            want[index] = want[behind] = "kept"
            continue
        clear_cycle = decision + clear
        clears.append(clear_cycle)
        # Spec 4.4: a frame in progress or completing in a ts_clear cycle is
        # dropped; a frame whose edge loaded in or before it, stale.
        want[index] = "dropped" if clear_cycle <= decision else "kept"
        load = max(c for c in loads if c < plain.frames[behind].start_cycle)
        want[behind] = "dropped" if load <= clear_cycle else "kept"
        force_ready[decision + 1] = 1
    exp = stim.build(random.Random("stop-set-events-handshake"), clears, force_ready=force_ready)
    starts = [f.start_cycle for f in plain.frames]
    got = {starts.index(f.start_cycle): "dropped" for f in exp.dropped}
    got.update({starts.index(f.start_cycle): "kept" for f in exp.taken})
    assert got == want and not exp.discarded, f"{label}: model {got}, spec {want}"
    dropped = {index for index, outcome in want.items() if outcome == "dropped"}
    kept_behind = [(behind, edge) for _, behind, edge, _ in pairs if behind not in dropped]
    check_intended(dut, exp, stim, label, dropped)
    taken = await drive(dut, exp, label)
    assert taken == len(exp.taken), f"{label}: {taken} frames taken, model {len(exp.taken)}"
    await release(dut)
    by_index = {starts.index(f.start_cycle): i for i, f in enumerate(exp.frames)}
    own = check_lock_timestamps(exp, label, [(by_index[b], edge) for b, edge in kept_behind])
    dut._log.info("%s: outcomes %s, kept frames behind on their own edge %s", label,
                  [want[i] for i in sorted(want)], own)


# ----------------------------------- a start edge whose first tick samples high
# High pulses over the first one, two or three tick samples of a start edge
# (0x8D: three, the edge three clocks before its first tick at
# P = 3.3, a start bit of seven tick samples): the start edge falls on one
# of the clocks of the tick period before its first tick, every one at
# short tick periods, five at long ones, the frame sent at the nominal rate
# from there; at short tick periods once with the real edge just before
# that clock and once almost a clock before it.
EDGE_TICK_HIGH_COUNTS = (1, 2, 3)
EDGE_TICK_HIGH_DATA = 0x8D
EDGE_TICK_HIGH_LEADS = (0.05, 0.95)


def edge_clocks_before_tick(period):
    """Clocks from a start edge to its first tick for EDGE_TICK_HIGH_COUNTS:
    1 .. ceil(P)-1, or five of them from a tick period of nine clocks on."""
    gap = -int(-period // 1)
    if gap <= 8:
        return tuple(range(1, gap))
    return tuple(sorted({1, gap // 4, gap // 2, 3 * gap // 4, gap - 1}))


def edge_tick_high_frame(stim, period, data, count, before, lead):
    """An 8N1 frame on a high line sent at the nominal rate (a bit of OS
    tick periods) from a real edge ``lead`` clocks before the cycle in which
    sync_i falls, ``before`` clocks ahead of the start edge's first tick,
    with sync_i high again from a clock after the edge through its first
    ``count`` tick samples and low from a clock before the next (for three:
    from the clock of the first through the clock of the third), a pulse
    under 2P. Idle ticks first until the tick grid has room. Returns (the
    start edge's cycle, the index of its first tick, the tick samples of
    its start bit)."""
    assert stim.level == 1 and stim.cfg.data_bits == 8 and stim.cfg.parity == PAR_NONE
    for _ in range(8 * OS):
        first = stim.position
        fits = stim._tick(first) - stim._tick(first - 1) > before
        if count == 3:
            fits = fits and span_under_two_periods(stim, first + 2, period)
        if fits:
            break
        stim.idle(1)
    else:
        raise AssertionError(f"no tick grid phase fits {count} high tick samples")
    edge = stim._tick(first) - before
    last = stim._tick(first + count - 1)
    if count == 3:
        rise, fall = stim._tick(first), last + 1
    else:
        # fall - 1 - rise < 2P
        rise = stim.rng.randint(max(edge + 1, int(last - 2 * period) + 1), stim._tick(first))
        fall = stim.rng.randint(last + 1, min(stim._tick(first + count),
                                              -int(-(rise + 1 + 2 * period) // 1) - 1))
    assert fall - 1 - rise < 2 * period
    stim.sync += [(edge, 0), (rise, 1), (fall, 0)]
    # each later bit from the first cycle at or after its real edge
    bits = frame_bits(stim.cfg, data)
    bit_clocks = OS * period
    changes = [-int(-(edge - lead + bit_clocks * position) // 1) for position in range(11)]
    assert changes[0] == edge and fall < changes[1]
    for position in range(1, len(bits)):
        if bits[position] != bits[position - 1]:
            stim.sync.append((changes[position], bits[position]))
    stim.level = 1
    while stim._tick(stim.position) < changes[-1]:
        stim.position += 1
    stim.start_edges.append(edge)
    stim.intended.append((data, "ok"))
    stim.plans.append(None)
    return edge, first, bisect_left(stim.ticks, changes[1]) - first


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def edge_first_tick_high(dut):
    """cp_rx_edge_tick_high, spec 4.3 ("Sampling at OVERSAMPLE = 8": age
    from the start edge's first tick, whatever it samples) and 4.4, target
    3: 8N1 frames sent at the nominal rate on an idle line whose start bit
    is high again from a clock after the start edge through its first one,
    two or three tick samples (a pulse under two ticks), with the start
    edge on the clocks of a tick period before its first tick
    (edge_clocks_before_tick, EDGE_TICK_HIGH_LEADS); 0x8D behind every
    three-sample pulse, random bytes with data bit 0 set
    (the bit a start placed late reads) behind the others. The pulse's
    falling end is a next edge the edge lock keeps out: the timestamp is
    the start edge's. At 8x the samples are placed from the edge's first
    tick, within two ticks after it (spec 4.3, margins). Every frame as
    sent, no false start, at both tick periods of STOP_GRIDS, against the
    model in every cycle, the bytes sent and the timestamps and, at 8x,
    each frame's first stop sample tick where spec 4.3 places it."""
    rng = random.Random("uart-rx-edge-first-tick-high")
    await start(dut)
    start_ticks = []

    def add_frames(stim, period, grid):
        cases = []
        leads = EDGE_TICK_HIGH_LEADS if period < 9 else (rng.random(),)
        for count in EDGE_TICK_HIGH_COUNTS:
            for before in edge_clocks_before_tick(period):
                for lead in leads:
                    data = EDGE_TICK_HIGH_DATA if count == 3 else rng.getrandbits(8) | 1
                    edge, first, samples = edge_tick_high_frame(stim, period, data, count,
                                                                before, lead)
                    cases.append((len(stim.intended) - 1, edge, first, (0, 1, 2), None))
                    start_ticks.append((count, samples))
                    stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, "start edge's first tick high",
                              "edge-tick-high", "frames (offset from the edge's first tick, est)")
    # The case meant: among them a start bit of OS-1 tick samples with three high.
    assert (3, OS - 1) in start_ticks, f"(high tick samples, start bit samples) {start_ticks}"
    dut._log.info("(high tick samples, start bit tick samples) %s", sorted(set(start_ticks)))
    if OS == 8:
        dut._log.info("cover: cp_rx_edge_tick_high")


# ------------------------------------------------- runs kept by the clock after
# A run of exactly three votes (not the newest) with the other level on the
# clock before its first vote and its own on the clock after its last: kept
# (spec 4.3). 0x75 with a start bit of OS-1 tick samples, high on
# its samples 2 and 3 from a clock after the tick before them to the clock
# before sample 4, so that the filter flips on sample 6 and the samples are
# placed two ticks later: the start's votes are samples 4 to 6 and data bit
# 0's first two. In a data bit, the parity bit and the stop bit: the bit
# before of OS-2 tick samples, so that the votes are the bit's samples 4 to 7
# and the next bit's first, the bit after of OS+2 (the later bits back on the
# tick grid; after the stop bit the start bit of a frame right behind), and
# the other level on sample 4 up to the clock before sample 5. (shape, frame
# format, bit position, data or None.)
VOTE_AFTER_SHAPES = [("start", PAR_NONE, 0, 0x75), ("data", PAR_NONE, 4, None),
                     ("parity", PAR_EVEN, 9, None), ("stop", PAR_NONE, 9, None)]


def vote_after_frame(stim, shape, parity, position, data):
    """The frame of one VOTE_AFTER_SHAPES entry (the stop shape with a
    random 8N1 frame right behind it) after stim.cfg becomes its format;
    the bit after ``position`` changes two clocks or more after its tick
    before. Returns (the frame's index, its start edge, its first tick
    index, the frame behind's index and start edge or None)."""
    stim.set_cfg(data_bits=8, parity=parity, two_stop=0)
    while True:
        data = stim.rng.getrandbits(8) if data is None else data
        bits = frame_bits(stim.cfg, data)
        # after the stop bit the start bit of the frame behind
        if bits[position] != (bits + [0])[position + 1]:
            break
        data = None
    lengths = [OS] * len(bits)
    if shape == "start":
        lengths[0] = OS - 1
        pulses = {0: (2, 2, "to_next")}
    else:
        lengths[position - 1] = OS - 2
        if position + 1 < len(bits):
            lengths[position + 1] = OS + 2
        pulses = {position: (OS // 2, 1, "to_next")}
    first = stim.position
    # At 8x the start shape's edge on its first tick sample's clock: the
    # low run before the pulse, two tick samples, is then not long (spec
    # 4.6), and the filter's flip, not a long start (spec 4.3), starts it.
    start_at = stim._tick(first) if OS == 8 and shape == "start" else None
    edge = tick_frame(stim, bits, lengths, pulses, start_at=start_at, late={position + 1})
    stim.intended.append((data, "ok"))
    stim.start_edges.append(edge)
    stim.plans.append(None if shape == "start" else stim._plan(first, 1))
    index, behind = len(stim.intended) - 1, None
    if shape == "stop":
        behind_data = stim.rng.getrandbits(8)
        behind_bits = frame_bits(stim.cfg, behind_data)
        behind_edge = tick_frame(stim, behind_bits, [OS] * len(behind_bits),
                                 start_at=change_cycle(stim, late=True))
        stim.intended.append((behind_data, "ok"))
        stim.start_edges.append(None)
        stim.plans.append(None)
        behind = (index + 1, behind_edge)
    return index, edge, first, behind


def check_vote_after(exp, stim, label, shaped):
    """At 8x, for each frame of ``shaped`` [(frame index, its start edge,
    bit position, level sent)]: the five votes of that bit's sample tick
    (spec 4.3's timing from spec_placement) are a run of exactly three of
    the level sent, not the newest, with the other level on the clock
    before its first vote and the level sent on the clock after its last:
    the case the clock after keeps (and the clock before alone would
    overturn). Returns the votes of each, oldest first."""
    if OS != 8:
        return []
    ticks = stim.ticks
    out = []
    for index, edge, position, level in shaped:
        placed, _ = spec_placement(stim, exp, edge)
        sample = placed + OS // 2 + 2 + OS * position
        votes = [exp.sync[ticks[k]] for k in range(sample - 4, sample + 1)]
        places = [k for k, vote in enumerate(votes) if vote == level]
        where = f"{label}: frame {index} bit {position}"
        assert len(places) == 3 and places[2] - places[0] == 2 and places[0] < 2, \
            f"{where}: votes {votes}"
        run = sample - 4 + places[0]
        before, after = exp.sync[ticks[run] - 1], exp.sync[ticks[run + 2] + 1]
        assert (before, after) == (1 - level, level), f"{where}: clocks around the run"
        out.append("".join(map(str, votes)))
    return out


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def vote_run_kept_by_clock_after(dut):
    """cp_rx_vote_after, spec 4.3 ("Sampling at OVERSAMPLE = 8": a run of
    three votes is bare only when the clock samples before its first vote
    and after its last both differ from it), target 3: 0x75
    (a start bit of OS-1 tick samples high on its samples 2 and 3, which
    places the samples two ticks late, so that the start's votes are a run
    of three low with the pulse on the clock before it and the start bit on
    the clock after it), and the same run in a data bit of an 8N1 frame,
    the even parity bit of an 8E1 frame and the stop bit of an 8N1 frame
    with a frame right behind it (VOTE_AFTER_SHAPES): each sample holds the
    level sent, where the clock before alone would overturn it. Every
    frame as sent, no false start, at both tick periods of STOP_GRIDS,
    against the model in every cycle, the bytes sent and the timestamps
    (spec 4.4), the clean starts' stop decisions from the tick grid and, at
    8x, the shapes of the votes from spec 4.3's placement, each frame's
    first stop sample tick where spec 4.3 places it (0x75 two ticks after
    its first tick). The same stimuli at 16x."""
    rng = random.Random("uart-rx-vote-run-kept-by-clock-after")
    await start(dut)
    shaped, behind = [], []

    def add_frames(stim, period, grid):
        cases = []
        shaped.clear()
        behind.clear()
        for shape, parity, position, data in VOTE_AFTER_SHAPES:
            index, edge, first, after = vote_after_frame(stim, shape, parity, position, data)
            level = frame_bits(stim.cfg, stim.intended[index][0])[position]
            shaped.append((index, edge, position, level))
            cases.append((index, edge, first, (2,) if shape == "start" else (0,), None))
            if after is not None:
                behind.append(after)
            stim.idle(2 * OS)
        return cases

    def after_run(exp, stim, label):
        votes = check_vote_after(exp, stim, label, shaped)
        check_lock_timestamps(exp, label, behind)
        if OS == 8:
            dut._log.info("%s: votes of the start, data, parity and stop samples %s", label,
                          votes)
    await run_next_edge_grids(dut, rng, add_frames, "vote run kept by the clock after",
                              "vote-after", "frames", after_run=after_run)
    if OS == 8:
        dut._log.info("cover: cp_rx_vote_after")


# ------------------------ high pulses on three tick samples of a start bit
# A high pulse on exactly three tick samples of a start bit (from the clock
# of the first through the clock of the third, under two ticks) from its
# first, second or third tick sample, data bit 0 high or low, in a start bit
# of OS tick samples or of OS-1. Spec 4.2 and 4.3 (8x): the pulse brings
# the filter's count back to saturation, so the filter flips on the third
# tick sample of 0 after the pulse, and with A the start edge's first tick
# the samples are placed for max(A, min(E - 4, A + 2)). From the pulse's
# first tick sample (est, offset of the placement from A), the clock before
# the pulse and the clock after it low:
# 0: the pulse on samples 0 to 2: the flip on sample 5, est 4, placed one
#    tick after A;
# 1: on samples 1 to 3: the flip on sample 6, est 4, placed two ticks
#    after A;
# 2: on samples 2 to 4: the flip on sample 7, est 5, placed two ticks
#    after A; but where the low run before the pulse (from the start edge)
#    is long (spec 4.6), the long start after tick A + 2 comes first and
#    places it for A (base 2, spec 4.3 "Long start").
# In a start bit of OS-1 tick samples sample 7 is data bit 0's first: with
# data bit 0 low the flip comes there all the same; with it high the filter
# does not flip before data bit 0 (among these frames the P 8.02 shape,
# 0xBF), and the frame starts on the long start (spec 4.3, "Long start"):
# one of its two low runs is long (spec 4.6), and the samples are placed
# for A itself: base 2 where the run before the pulse is the long one (the
# long start in the cycle after A + 2); where only the run after it is, the
# pulse's end is the next edge B = A + 5, and the long start after A + 7 (B
# + 2, age 7) keeps A in reserve, its re-qualification on B + 6 reading
# data bit 0 high: to DATA placed for A, seven ticks before the arming tick
# ("Which edge Y is"). At 16x none of this exists: the same stimuli at the
# short tick period, as sent.
START_THREE_SAMPLE_SHAPES = {0: (4, 1), 1: (4, 2), 2: (5, 2)}
START_THREE_SAMPLE_GRIDS = {8: [("P 8.02", 32, 535_532_082)] + STOP_GRIDS[8],
                            16: STOP_GRIDS[16][1:]}


def three_sample_pulse_frame(stim, period, start_len, first, data, behind):
    """One 8N1 frame ``data`` whose start bit holds ``start_len`` tick
    samples and a high pulse on exactly its tick samples ``first`` ..
    ``first`` + 2, on an idle line or, with ``behind``, right behind a
    random 8N1 frame, and a random 8N1 frame right behind it. Idle ticks
    first until the pulse lies under 2P. Returns (its index, its start
    edge, its first tick's index)."""
    cfg = stim.cfg
    bits = frame_bits(cfg, data)
    lead = len(frame_bits(cfg, 0)) * OS if behind else 0
    for _ in range(8 * OS):
        if span_under_two_periods(stim, stim.position + lead + first + 2, period):
            break
        stim.idle(1)
    else:
        raise AssertionError(f"no tick grid phase fits the start pulse at {first}")
    if behind:
        ahead = stim.rng.getrandbits(8)
        first_low = stim.position
        edge = tick_frame(stim, frame_bits(cfg, ahead), [OS] * len(bits))
        stim.intended.append((ahead, "ok"))
        stim.start_edges.append(edge)
        stim.plans.append(stim._plan(first_low, 1))
    first_tick = stim.position
    edge = tick_frame(stim, bits, [start_len] + [OS] * (len(bits) - 1),
                      {0: (first, 3, "ticks")})
    stim.intended.append((data, "ok"))
    stim.start_edges.append(edge)
    stim.plans.append(None)
    index = len(stim.intended) - 1
    after = stim.rng.getrandbits(8)
    first_low = stim.position
    stim.start_edges.append(tick_frame(stim, frame_bits(cfg, after), [OS] * len(bits)))
    stim.intended.append((after, "ok"))
    stim.plans.append(stim._plan(first_low, 1))
    return index, edge, first_tick


def long_start_base(stim, edge, first_tick, first):
    """At 8x, for a start bit from ``edge`` whose first tick is
    ``first_tick`` with a high pulse on its tick samples ``first`` ..
    ``first`` + 2 from the clock of the first through the clock of the
    third, and data bit 0 high at the bit's end: the ticks from the edge
    its long start is placed for to its arming tick (spec 4.3, "Long
    start"), 2 where the low run before the pulse (from the edge to the
    clock before the pulse) is long (spec 4.6), else 7 where the run after
    it (from the clock after the pulse to data bit 0's rise, in a start bit
    of OS-1 samples) is: that run begins on the next edge, five ticks after
    the start edge, and the re-qualification that reads data bit 0 high
    places the frame for the start edge ("Which edge Y is"); None where
    neither is, or at 16x."""
    if OS != 8:
        return None
    ticks = stim.ticks
    rise, fall = ticks[first_tick + first], ticks[first_tick + first + 2] + 1
    if run_is_long(stim, edge, rise - 1):
        return 2
    bit0_rise = next((c for c, level in stim.sync if level and c > fall), None)
    if bit0_rise is not None and run_is_long(stim, fall, bit0_rise - 1) and \
            bisect_left(ticks, bit0_rise) == first_tick + OS - 1:
        return 7
    return None


async def start_pulse_three_samples_case(dut, start_len, name, seed):
    """The frames of START_THREE_SAMPLE_SHAPES in start bits of
    ``start_len`` tick samples, data bit 0 high and low, each on an idle
    line and right behind a frame, with a frame right behind it (data 0xBF
    for the pulse on the third to fifth tick samples of a start bit of OS-1
    with data bit 0 high, else random), at the tick grids of
    START_THREE_SAMPLE_GRIDS (run_next_edge_grids as ``name`` with the seed
    ``seed``); at 8x each frame placed as START_THREE_SAMPLE_SHAPES gives,
    the frames behind and in front of it for their own first low tick
    sample. At 8x a pulse on the third to fifth tick samples leaves the
    filter two low samples before it (spec 4.3, "Long start"): where that
    low run is long (spec 4.6) the long start in the cycle after the third
    tick places the frame for its first tick (base 2), before the filter's
    flip; so does the frame the filter does not pass at all (a start bit of
    seven tick samples, data bit 0 high), also where only its run after the
    pulse is long: a long start for the pulse's end that keeps the start
    edge in reserve and turns to it on data bit 0 (long_start_base, 7 ticks
    from A at the arm; the case meant has one of the two).
    Returns the bases of the frames on a long start."""
    rng = random.Random(seed)
    await start(dut)
    long_bases = []

    def add_frames(stim, period, grid):
        cases = []
        for first, (est, offset) in START_THREE_SAMPLE_SHAPES.items():
            for bit0 in (1, 0):
                for behind in (False, True):
                    unpassed = OS == 8 and (start_len, first, bit0) == (OS - 1, 2, 1)
                    data = 0xBF if (start_len, first, bit0) == (OS - 1, 2, 1) else \
                        (rng.getrandbits(8) & 0xFE) | bit0
                    index, edge, first_tick = three_sample_pulse_frame(stim, period, start_len,
                                                                       first, data, behind)
                    if behind:
                        cases.append((index - 1, stim.start_edges[index - 1],
                                      stim.plans[index - 1][0], (0,), (2,)))
                    base = long_start_base(stim, edge, first_tick, first) if first == 2 \
                        else None
                    assert base is not None or not unpassed, \
                        f"{name}, {grid}: neither low run of the start bit is long"
                    if base is not None:
                        long_bases.append(base)
                        cases.append((index, edge, first_tick, (0,), (base,)))
                    else:
                        cases.append((index, edge, first_tick, (offset,), (est,)))
                    cases.append((index + 1, stim.start_edges[index + 1],
                                  stim.plans[index + 1][0], (0,), None))
                    stim.idle(2 * OS)
        return cases
    await run_next_edge_grids(dut, rng, add_frames, name, seed,
                              "frames (offset from the first tick, est)",
                              grids=START_THREE_SAMPLE_GRIDS[OS])
    return long_bases


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def start_pulse_on_three_samples(dut):
    """cp_rx_next_edge, spec 4.2 and 4.3, target 3: 8N1 frames whose start
    bit of OS tick samples holds a high pulse under two ticks on exactly
    three tick samples from its first, second or third
    (START_THREE_SAMPLE_SHAPES), data bit 0 high and low, each on an idle
    line and right behind a frame, with a frame right behind it. At 8x the
    filter's flip starts each frame, placed one tick after its start edge's
    first tick (est 4) for the pulse on the first to third tick samples,
    two ticks after it (est 4) for the second to fourth and two ticks after
    it (est 5) for the third to fifth, unless its two low tick samples
    before the pulse are a long run (spec 4.6): then the long start (spec
    4.3) after the third tick places it for that first tick (base 2); the
    frames behind on their own start edges. Every frame as sent with its own start edge's timestamp, no false
    start, at the tick periods 8.02, 54.254 and 3.3 (16x: 3.3), against the
    model in every cycle, the clean frames' stop decisions from the tick
    grid and, at 8x, each frame's first stop sample tick where spec 4.3
    places it."""
    await start_pulse_three_samples_case(dut, OS, "start pulse on three samples",
                                         "uart-rx-start-pulse-on-three-samples")


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def start_pulse_on_three_of_short_start(dut):
    """cp_rx_long_start (to START), spec 4.2, 4.3 ("Long start") and 4.6,
    target 3: start_pulse_on_three_samples with start bits of OS-1 tick
    samples, among them at 8x the P 8.02 shape (a start bit of seven tick
    samples, the pulse on its third to fifth, data bit 0 high: 0xBF): the
    filter does not flip before data bit 0, and the frame starts on the
    long start, placed for its first tick (base 2 with its low run before
    the pulse long; with only the run after it, a long start for the
    pulse's end that turns to the start edge, 7 ticks before the arm).
    Every frame as sent; the others placed as START_THREE_SAMPLE_SHAPES
    gives (the flip on sample 7 is then data bit 0's first, low). At 16x
    every frame as sent."""
    bases = await start_pulse_three_samples_case(dut, OS - 1,
                                                 "start pulse on three of a short start",
                                                 "uart-rx-start-pulse-on-three-of-short-start")
    if OS == 8:
        assert bases, "no start bit of seven tick samples that the filter does not pass"
        dut._log.info("frames on the long start, by base: %s", bases)
        if 2 in bases:
            dut._log.info("cover: cp_rx_long_start (to START, base 2)")


# ------------------------------------------------------ long starts at 8x
# Start bits the filter does not pass (spec 4.3, "Long start"), built tick
# by tick: (level, tick samples, where the change to it lands), "early" on
# the first clock after the tick before, "tick" on the clock of its first
# tick sample. A high pulse from the clock of its first tick sample through
# the clock of its last is under 2P where those ticks lie under 2P apart.
# A long start is placed for lbase = next_age ticks back ("Which edge Y
# is"): on a clean line for the start edge A, or for the next edge B where
# a fall ends a high run that the edge lock keeps (spec 4.4); behind a low
# pulse in the stop bit ahead whose edge the register takes, the start
# bit's own edge is B, and a fall after a pulse in the start bit is a third
# edge, which next_age does not follow.
# TO_START: a start bit of OS-1 tick samples, a high pulse on its third to
# fifth, the low run before the pulse from the first clock after the tick
# before the start bit (about 3P - 2 clocks: long), data bit 0 high from
# the first clock after the start bit's last tick: the long start in the
# cycle after the start bit's tick 2, base 2 (no later edge by then).
# AFTER_PULSE: the same start bit with its edge on its first tick's clock
# (the run before the pulse 2P - 1 clocks at most: not long) and data bit 0
# rising on its own first tick's clock (the run after the pulse about 3P -
# 2 clocks: long), so that the run turns long after the start bit's tick 6
# (after_pulse_fits): armed on its tick 7. Behind a stop pulse, base 7 (the
# pulse's end a third edge), straight to DATA, its tick sample Y + 6 low.
# On a clean line the pulse's end is the next edge, B = A + 5: lbase 2 with
# age 7, the start edge A kept in reserve, and data bit 0, high, turns the
# frame to it (long_start_edge_in_reserve).
# REFUSED: low on the first two tick samples from the clock of the first,
# high on the next two (a high run the edge lock keeps), low on the next
# two from the clock after the tick before them up to the clock of the one
# after (about 3P - 2 clocks: long after the start bit's tick 5), high from
# there: armed on its tick 6. Behind a stop pulse, base 6, whose tick
# sample Y + 6 is high, so nothing starts (base 7 has no such case: a run
# long by tick E covers tick E - 1, Y + 6 at base 7). On a clean line the
# fall after the high run is the next edge, B = A + 4: lbase 2 (age 6, no
# reserve), a long start to START for B whose re-qualification on tick B +
# 6 reads high, a false start.
# BASE6_TO_DATA: low on two tick samples, high on two, low on three, each
# from the clock of its first tick sample, the last run through the clock
# of its last, data bit 0 high from the next clock: where those three ticks
# lie 2P or more apart (base6_fits) that run is long in the cycle of its
# last tick (spec 4.6), and the filter's flip there waits for the next
# clock sample, which is high, and is abandoned (spec 4.2): behind a stop
# pulse, armed on the start bit's tick 6, base 6, its tick sample Y + 6
# low: straight to DATA.
# FALSE: low on two tick samples from the first clock after the tick
# before them to the clock before the third (long), high from there: a
# long start after tick A + 2 whose re-qualification on tick A + 6 reads
# high.
# NEWEST: AFTER_PULSE with a low pulse under two ticks on data bit 0's tick
# samples 2 to 4 (from the clock of the first through the clock of the
# third), the rest of the frame high: on a clean line the re-qualification
# of the reserve on tick B + 6 (data bit 0's sample 4) votes 1, 1, 0, 0, 0
# after a high clock, a bare run of the newest three, which the next clock
# sample, high, settles: a false start in the cycle after the tick.
LONG_TO_START = [(0, 2, "early"), (1, 3, "tick"), (0, OS - 6, "early")]
LONG_AFTER_PULSE = [(0, 2, "tick"), (1, 3, "tick"), (0, OS - 6, "early")]
LONG_REFUSED = [(0, 2, "tick"), (1, 2, "tick"), (0, 2, "early"), (1, 3 * OS, "tick")]
LONG_BASE6_TO_DATA = [(0, 2, "tick"), (1, 2, "tick"), (0, OS - 5, "tick")]
LONG_FALSE = [(0, 2, "early"), (1, 3 * OS, "tick")]
LONG_NEWEST = LONG_AFTER_PULSE + [(1, 2, "tick"), (0, 3, "tick"), (1, 9 * OS, "early")]
# On an idle line, ahead of a start shape: a low pulse of one clock on a
# tick sample's clock, then two high tick samples, which keep the edge lock
# (spec 4.4) and bring the filter's count back to saturation (spec 4.2):
# the pulse's edge is the start edge, the shape's fall the next edge.
IDLE_PULSE_AHEAD = [(0, 1, "tick"), (1, 2, "early")]
# Low pulses under two ticks in the stop bit of a frame ahead (grid_frame's
# pulses), two high tick samples after them, with the same effect: the frame
# behind starts on its own edge B, the next edge. SHORT: one clock on the
# stop bit's tick sample OS - 3, before its sample tick S (at 8x), the frame
# right behind. ON_S: one clock on tick sample OS - 2 (S at 8x), then the
# stop bit's last tick sample and one idle tick high: the start edge three
# ticks before B, on S (a row of spec 4.3's table of Y, which the long start
# does not read). FIVE: the three tick samples from OS - 5, from the clock
# of the first through the clock of the third, the frame right behind, the
# first five ticks before B: a long start to START on B + 2 then has age 7
# and keeps the pulse's edge in reserve. (stop pulse, idle ticks after the
# frame ahead) each.
STOP_PULSE_SHORT = (OS - 3, 1)
STOP_PULSE_ON_S = (OS - 2, 1)
STOP_PULSE_FIVE = (OS - 5, 3)
AHEAD_SHORT = (STOP_PULSE_SHORT, 0)
AHEAD_ON_S = (STOP_PULSE_ON_S, 1)
AHEAD_FIVE = (STOP_PULSE_FIVE, 0)
AHEAD_CLEAN = (None, 0)
LONG_START_GRIDS = START_THREE_SAMPLE_GRIDS


def change_at(stim, where):
    """The cycle of a change before the next tick sample: "early" the first
    clock after the tick before, "tick" that sample's own clock."""
    if where == "early":
        return stim._tick(stim.position - 1) + 1
    return stim._tick(stim.position)


def long_shape(stim, period, shape, data=None, bit0_at="early", fits=None, first_at=None,
               sent=True):
    """On a high line, the start shape ``shape`` [(level, tick samples,
    where)] (the first entry low: the start edge), then with ``data`` an 8N1
    frame's data bits from data bit 0 (its change at ``bit0_at``) and the
    stop bit, OS tick samples each. Idle ticks first until ``fits(stim,
    first tick index)`` and ``first_at(first tick index)`` hold (each where
    given). ``sent``: the frame is one the receiver must record (else its
    bits go out on the line and nothing is expected of them). Returns (the
    frame's index or None, the start edge's cycle, its first tick's
    index)."""
    assert stim.level == 1 and stim.cfg.data_bits == 8 and stim.cfg.parity == PAR_NONE
    # (a tick grid whose spacings repeat every few ticks, with first_at
    # picking one index in eight, drifts through its phases slowly)
    for _ in range(64 * OS):
        if (fits is None or fits(stim, stim.position)) and (first_at is None or
                                                      first_at(stim.position)):
            break
        stim.idle(1)
    else:
        raise AssertionError("no tick grid phase fits the start shape")
    first = stim.position
    edge = change_at(stim, shape[0][2])
    for level, count, where in shape:
        assert level != stim.level
        stim.hold(level, count, at=change_at(stim, where))
    if data is None:
        return None, edge, first
    bits = frame_bits(stim.cfg, data)
    for position, bit in enumerate(bits[1:], 1):
        at = change_at(stim, bit0_at) if position == 1 and bit != stim.level else None
        stim.hold(bit, OS, at=at)
    if not sent:
        return None, edge, first
    stim.intended.append((data, "ok"))
    stim.start_edges.append(edge)
    stim.plans.append(None)
    return len(stim.intended) - 1, edge, first


def pulse_fits(period, pulse_first):
    """fits for long_shape: the high pulse on tick samples pulse_first ..
    pulse_first + 2 of the start bit lasts under 2P."""
    return lambda stim, first: span_under_two_periods(stim, first + pulse_first + 2, period)


def after_pulse_fits(period, more=None):
    """fits for LONG_AFTER_PULSE from its first tick A: the pulse under 2P,
    the low run before it not long and the one after it long after tick A
    + 6 (spec 4.6), so that long_start arms on tick A + 7; and ``more``
    where given."""
    def fits(stim, a):
        n = long_from(stim, stim._tick(a + 4) + 1, stim._tick(a + 7) - 1)
        return span_under_two_periods(stim, a + 4, period) and n is not None and \
            n > stim._tick(a + 6) and \
            not run_is_long(stim, stim._tick(a), stim._tick(a + 2) - 1) and \
            (more is None or more(stim, a))
    return fits


def base6_fits(stim, b):
    """fits for LONG_BASE6_TO_DATA from its first tick B: its last low run,
    from the clock of tick B + 4 through the clock of B + 6, long (spec
    4.6)."""
    return run_is_long(stim, stim._tick(b + 4), stim._tick(b + 6))


def long_from(stim, first, last):
    """Spec 4.6 from the clock samples for a low run of sync_i in cycles
    ``first`` .. ``last`` at the stimulus's constant increment: the first
    cycle at which it is long, (n - first) x inc >= 2^(ACC_W+1), or None."""
    need = -(-(1 << (stim.acc_w + 1)) // stim.acc.inc)
    return first + need if first + need <= last else None


def arming_tick(stim, runs):
    """The index of the tick that arms long_start for the low runs ``runs``
    [(first, last cycle)] (spec 4.3: the first tick at or after the first
    cycle in which one of them is long), or None where none is long."""
    longs = [n for n in (long_from(stim, first, last) for first, last in runs) if n is not None]
    return bisect_left(stim.ticks, min(longs)) if longs else None


def low_runs(stim, since, until):
    """The low runs of sync_i [(first, last cycle)] that begin in cycles
    ``since`` .. ``until``."""
    levels = normalize(stim.sync)
    out = []
    for k, (cycle, level) in enumerate(levels):
        if level == 0 and since <= cycle <= until:
            end = levels[k + 1][0] - 1 if k + 1 < len(levels) else NEVER_CYCLE
            out.append((cycle, end))
    return out


NEVER_CYCLE = 1 << 40


def ahead_fits(stim, period, ahead, fits=None):
    """holds(first tick index of a frame ahead) for frame_then_long with
    ``ahead`` (stop pulse or None for a clean stop bit, idle ticks after
    the frame): the stop pulse under 2P and ``fits(stim, the start shape's
    first tick index)``."""
    stop_pulse, idle = ahead
    length = len(frame_bits(stim.cfg, 0)) * OS

    def holds(first):
        if stop_pulse is not None:
            begin = first + length - OS + stop_pulse[0]
            if not under_two_periods(stim, begin, begin + stop_pulse[1] - 1, period):
                return False
        return fits is None or fits(stim, first + length + idle)
    return holds


def frame_then_long(stim, ahead, shape, data=None, bit0_at="early"):
    """From now, an 8N1 frame ahead (a random byte; with a stop pulse its
    data bit 7 high, so that the edge lock has released before the stop
    bit, and the pulse in its stop bit as grid_frame places it), the idle
    ticks of ``ahead`` (stop pulse or None, idle ticks) and then
    long_shape's ``shape`` (with ``data`` and ``bit0_at``). Behind a stop
    pulse the edge register takes the pulse's edge and the lock keeps the
    high run after it (spec 4.4; asserted at 8x): the shape's fall is the
    next edge B, and its frame's timestamp the pulse's. Returns (the frame
    ahead's index, its start edge, its first low tick sample, the shape's
    frame index or None, the edge of its timestamp, its own fall, its first
    tick's index)."""
    stop_pulse, idle = ahead
    ahead_data = stim.rng.getrandbits(8) | (0x80 if stop_pulse is not None else 0)
    pulses = {} if stop_pulse is None else {len(frame_bits(stim.cfg, 0)) - 1: stop_pulse}
    ahead_edge, ahead_first, spans = grid_frame(stim, ahead_data, pulses)
    ahead_index = len(stim.intended) - 1
    stim.idle(idle)
    index, own_edge, first = long_shape(stim, None, shape, data, bit0_at)
    ts_edge = own_edge
    if stop_pulse is not None:
        [(stop_fall, stop_rise)] = spans
        kept = lock_kept(stim, stop_rise, own_edge)
        assert OS == 16 or kept, "the edge lock released before the start edge"
        if kept:
            ts_edge = stop_fall
            if index is not None:
                stim.start_edges[index] = stop_fall
    return ahead_index, ahead_edge, ahead_first, index, ts_edge, own_edge, first


def long_behind(stim, period, ahead, shape, data=None, bit0_at="early", fits=None):
    """frame_then_long after the fewest idle ticks that fit it
    (ahead_fits)."""
    holds = ahead_fits(stim, period, ahead, fits)
    for _ in range(16 * OS):
        if holds(stim.position):
            break
        stim.idle(1)
    else:
        raise AssertionError("no tick grid phase fits the frame ahead and the start shape")
    return frame_then_long(stim, ahead, shape, data, bit0_at)


async def run_long_case(dut, stim, label, seed, cases):
    """Model run, every output against the model in every cycle and the
    frames against the bytes sent and their start edges (run_stop_case); at
    8x the frames of ``cases`` (check_placements) where spec 4.3 places
    them. Returns the expectation."""
    exp, seen = await run_stop_case(dut, stim, label, seed)
    if OS == 8 and cases:
        placed = check_placements(exp, stim, label, cases)
        dut._log.info("%s: frames placed (offset from the first tick, base) %s", label, placed)
    return exp


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def long_start_to_start_and_to_data(dut):
    """cp_rx_long_start (to START and to DATA), spec 4.3 ("Long start",
    "Which edge Y is") and 4.6, target 3: 8N1 frames with data bit 0 high
    whose start bit of OS-1 tick samples holds a high pulse under two ticks
    that the filter never passes: LONG_TO_START on an idle line, its low
    run before the pulse long, a long start in the cycle after tick A + 2
    to START (base 2); and behind a frame whose stop bit holds a low pulse
    under two ticks (AHEAD_SHORT, before S, and AHEAD_ON_S, on S with an
    idle tick after the frame: its edge the start edge and the frame's
    timestamp, the start bit's edge B the next edge), the same (base 2 for
    B, age 5: no start edge in reserve), LONG_AFTER_PULSE, only its run
    after the pulse long, a long start after tick B + 7 straight to DATA
    (base 7, the tick sample B + 6 low), and LONG_BASE6_TO_DATA, only its
    last low run long, on its last tick, a long start after tick B + 6
    straight to DATA (base 6, the arming tick's sample low), each placed
    for B wherever the stop pulse lies. From the clock samples and the tick
    grid (spec 4.6): which
    run is long, the arming tick, the start cycle right after it and the
    state it enters (idle_o 1 in it for START, an idle point, 0 for DATA);
    every frame as sent with its timestamp, placed for its start bit's
    first tick (offset 0) at the base named, no start edge kept in reserve,
    against the model in every cycle, at tick periods 8.02, 54.254 and 3.3.
    The same stimuli at 16x (3.3), where the filter passes the start bits,
    against the model and as sent."""
    rng = random.Random("uart-rx-long-start-to-start-and-to-data")
    await start(dut)
    bases = []
    for grid, acc_w, baud_inc in LONG_START_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        stim = grid_stimulus(rng, acc_w, baud_inc)
        cases, arms = [], []
        shapes = {2: (LONG_TO_START, "early", pulse_fits(period, 2)),
                  7: (LONG_AFTER_PULSE, "tick", after_pulse_fits(period)),
                  6: (LONG_BASE6_TO_DATA, "early", base6_fits)}
        # (base, the frame ahead: None for an idle line)
        for base, ahead in ((2, None), (2, AHEAD_ON_S), (7, AHEAD_SHORT), (7, AHEAD_ON_S),
                            (6, AHEAD_SHORT), (6, AHEAD_ON_S)) * 2:
            shape, bit0_at, fits = shapes[base]
            data = rng.getrandbits(8) | 1
            if ahead is None:
                index, edge, first = long_shape(stim, period, shape, data, bit0_at, fits)
                own = edge
            else:
                *_, index, edge, own, first = long_behind(stim, period, ahead, shape, data,
                                                          bit0_at, fits)
            runs = low_runs(stim, own, stim.ticks[first + OS - 1])
            longs = [long_from(stim, *run) is not None for run in runs]
            # the case meant: base 2 with the run before the pulse long,
            # 7 and 6 with only the start bit's last low run long
            assert OS == 16 or (longs[0] if base == 2 else longs[-1] and not any(longs[:-1])), \
                f"{grid}: base {base}, low runs long {longs}"
            arms.append((index, arming_tick(stim, runs), first, base))
            cases.append((index, edge, first, (0,), (base,)))
            bases.append(base)
            stim.idle(2 * OS)
        label = f"long start to START and to DATA, {grid}"
        exp = await run_long_case(dut, stim, label, f"long-start-{grid}", cases)
        if OS != 8:
            continue
        reserved = {cycle for cycle, *_ in exp.long_alts}
        for index, arm, first, base in arms:
            frame = exp.frames[index]
            where = f"{label}: frame {index} (base {base})"
            start_cycle = stim.ticks[first + base] + 1
            assert arm == first + base and frame.start_cycle == start_cycle, \
                f"{where}: armed on tick {arm} (want {first + base}), started in cycle " \
                f"{frame.start_cycle}, want {start_cycle}"
            entered = START if base == 2 else DATA
            assert exp.state_at(start_cycle + 1) == entered and \
                exp.idle[start_cycle] == int(base == 2), \
                f"{where}: state {exp.state_at(start_cycle + 1)}, idle_o " \
                f"{exp.idle[start_cycle]} in the start cycle"
            assert base != 6 or exp.sync[stim.ticks[first + 6]] == 0, \
                f"{where}: the arming tick's sample high"
            assert start_cycle not in reserved, f"{where}: a start edge kept in reserve"
    if OS == 8:
        dut._log.info("cover: cp_rx_long_start (to START base 2, to DATA base 7 and 6: %s)",
                      bases)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def long_start_refused_or_false(dut):
    """cp_rx_long_start (refused), spec 4.3 ("Long start", "Which edge Y
    is") and 4.6: LONG_REFUSED behind a frame whose stop bit holds a low
    pulse under two ticks (AHEAD_SHORT, AHEAD_ON_S; the start bit's edge B
    the next edge, the fall after its high run a third one): long_start armed
    on tick B + 6, base 6, its tick sample Y + 6 high: nothing starts,
    idle_o stays 1, no false start; LONG_FALSE on an idle line (a long low
    run on two tick samples that the filter does not pass: a long start to
    START after tick A + 2 whose re-qualification on tick A + 6 reads high,
    a false start: idle_o 0 from the cycle after tick A + 2 through tick A
    + 6, no record); and LONG_REFUSED on an idle line, where the fall after
    its high run is the next edge B = A + 4 (lbase 2, age 6: no start edge
    in reserve): a long start to START after tick A + 6, placed for B, whose
    re-qualification on tick B + 6 reads high, a false start there. From
    the clock samples and the tick grid: the run long, the arming tick, the
    tick sample of Y + 6 and the re-qualification's vote (vote_at); an 8N1
    frame after each, as sent. Against the model in every cycle at tick
    periods 8.02, 54.254 and 3.3; the same stimuli at 16x (3.3), where
    nothing starts from them either."""
    rng = random.Random("uart-rx-long-start-refused-or-false")
    await start(dut)
    counts = {"refused": 0, "false": 0, "false on the next edge": 0}
    for grid, acc_w, baud_inc in LONG_START_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        stim = grid_stimulus(rng, acc_w, baud_inc)
        shapes = []
        # (arming tick, re-qualification tick) from the shape's first tick
        ticks_of = {"refused": (6, None), "false": (2, 6), "false on the next edge": (6, 10)}
        for kind, ahead in (("refused", AHEAD_SHORT), ("refused", AHEAD_ON_S), ("false", None),
                            ("false on the next edge", None)) * 2:
            if kind == "refused":
                *_, own, first = long_behind(stim, period, ahead, LONG_REFUSED)
            else:
                _, own, first = long_shape(stim, period, LONG_FALSE if kind == "false"
                                           else LONG_REFUSED)
            runs = low_runs(stim, own, stim.ticks[first + 5])
            arm = arming_tick(stim, runs)
            assert OS == 16 or arm == first + ticks_of[kind][0], \
                f"{grid}: {kind} armed on {arm}"
            shapes.append((kind, first))
            stim.frame(rng.getrandbits(8))
            stim.idle(2 * OS)
        label = f"long start refused or false, {grid}"
        exp = await run_long_case(dut, stim, label, f"long-refused-{grid}", [])
        if OS != 8:
            continue
        ticks = stim.ticks
        for kind, first in shapes:
            where = f"{label}: {kind} from tick {first}"
            arm, requal = ticks_of[kind]
            if kind == "refused":
                assert exp.sync[ticks[first + 6]] == 1, f"{where}: Y + 6 sampled low"
                window = range(ticks[first] - 1, ticks[first + 6 + OS])
                assert all(exp.idle[c] for c in window), f"{where}: the receiver left HUNT"
                assert ticks[first + 6] + 1 in exp.long_refused, \
                    f"{where}: no refusal in cycle {ticks[first + 6] + 1}"
            else:
                # the long start in the cycle after the arming tick (still
                # HUNT), START from the next through the re-qualification
                # tick, a false start there
                assert vote_at(exp, stim, first + requal) == 1, \
                    f"{where}: re-qualification vote {vote_at(exp, stim, first + requal)}"
                busy = range(ticks[first + arm] + 2, ticks[first + requal] + 1)
                assert not any(exp.idle[c] for c in busy) and \
                    exp.idle[ticks[first + requal] + 1] and \
                    ticks[first + requal] in exp.false_starts, \
                    f"{where}: idle_o {[exp.idle[c] for c in busy]}, false starts " \
                    f"{exp.false_starts}"
            counts[kind] += 1
        assert len(exp.false_starts) == sum(1 for kind, _ in shapes if kind != "refused"), \
            f"{label}: false starts {exp.false_starts}"
    if OS == 8:
        dut._log.info("long starts refused at base 6, false starts after a long start (for "
                      "the start edge, for the next edge): %s", counts)
        dut._log.info("cover: cp_rx_long_start (refused by its re-qualification sample)")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def long_start_held_through_adoption(dut):
    """cp_rx_long_adopt, spec 4.3 ("Long start", "Deferred start") and 2.3:
    LONG_TO_START frames (long_start armed on tick A + 2) with adopt_i high
    in the cycle after the arming tick, and (above four clocks a tick) in
    that cycle and the next: the first adoption cycle places the long start
    and the frame starts in the first cycle after them, placed for its
    first tick (base 2) and received as sent. The tick grid phase keeps
    ticks out of the adoption cycles and the start cycle; in the cases
    added after those, where the tick grid has the gap (P 3.3), the tick
    after the arming one falls in the start cycle after two adoption
    cycles, and counts there as in START.
    Against the model in every cycle at tick periods 8.02, 54.254 and 3.3;
    the same stimuli at 16x (3.3), where adopt_i holds the filter's start."""
    rng = random.Random("uart-rx-long-start-adoption")
    await start(dut)
    held = 0
    for grid, acc_w, baud_inc in LONG_START_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        stim = grid_stimulus(rng, acc_w, baud_inc)
        cases, holds = [], []
        # (adoption cycles, cycles from the arming tick to the next): first
        # None, no tick in the adoption cycles nor in the start cycle after
        # them (two adoption cycles and the start cycle fit between two
        # ticks only from a tick period of four clocks on); then the next
        # tick in the second adoption cycle or in the start cycle, where the
        # tick grid has that gap (spec 4.3, "Deferred start": counted as in
        # START)
        shapes = [(count, None) for count in ((1, 2, 1, 2) if period > 4 else (1, 1))]
        shapes += [(count, gap) for count in (1, 2) for gap in tick_gaps(period)
                   if 2 <= gap <= count + 1]
        for count, gap in shapes:
            def fits(stim, first, count=count, gap=gap):
                after = stim._tick(first + 3) - stim._tick(first + 2)
                return pulse_fits(period, 2)(stim, first) and (
                    after > count + 1 if gap is None else after == gap)
            index, edge, first = long_shape(stim, period, LONG_TO_START, rng.getrandbits(8) | 1,
                                            "early", fits)
            arm = stim.ticks[first + 2]
            if OS == 8:
                stim.adopts |= {arm + k for k in range(1, count + 1)}
                holds.append((index, arm + count + 1))
            cases.append((index, edge, first, (0,), (2,)))
            stim.idle(2 * OS)
        if OS == 16:
            # the filter's start cycle, after its flip on the third low sample
            plain = stim.build(random.Random(f"long-adopt-plain-{grid}"))
            stim.adopts = {f.start_cycle for f in plain.frames}
        label = f"long start held through adoption, {grid}"
        exp = await run_long_case(dut, stim, label, f"long-adopt-{grid}", cases)
        for index, cycle in holds:
            frame = exp.frames[index]
            assert frame.start_cycle == cycle, \
                f"{label}: frame {index} started in cycle {frame.start_cycle}, want {cycle}"
            held += 1
    if OS == 8:
        dut._log.info("%d long starts deferred by one or two adoption cycles", held)
        dut._log.info("cover: cp_rx_long_adopt")


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def long_start_gap_from_gap_early(dut):
    """cp_rx_gap (long start), spec 4.3 ("Long start", "Which edge Y is",
    "Idle gap"): the first frame after reset on a long start more than two
    ticks after its start edge A, which takes the gap flag from gap_early:
    LONG_AFTER_PULSE, a long start after tick A + 7 for the next edge A + 5
    that keeps A in reserve and turns to it on data bit 0; and
    IDLE_PULSE_AHEAD then LONG_AFTER_PULSE, whose start edge A is the idle
    pulse's and start bit's edge the next edge B = A + 3, a long start after
    tick B + 7 straight to DATA (base 7). idle_gap set so that the idle
    count in the cycle after tick A + 2, the tick that made age 2
    (gap_early), is just at the threshold (idle_gap x 8 ticks: gap set), or
    one tick short of it (gap clear, though the count at the long start is
    over it): the count is every tick from reset through tick A + 2 (in
    HUNT on a high filtered line). Frame as sent with the timestamp of A,
    placed for A or B with 7 ticks to the arm, its gap flag as reckoned,
    against the model in every cycle at tick periods 8.02, 54.254 and 3.3;
    the same stimuli at 16x (3.3) against the model and as sent."""
    rng = random.Random("uart-rx-long-start-gap")
    await start(dut)
    flags = {"turned to A": [], "base 7": []}
    for grid, acc_w, baud_inc in LONG_START_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        for kind in flags:
            for short in (0, 1):
                stim = GridStimulus(rng, acc_w, baud_inc)
                stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0)
                # the start bit's first tick from A
                own = 0 if kind == "turned to A" else 3
                shape = LONG_AFTER_PULSE if own == 0 else IDLE_PULSE_AHEAD + LONG_AFTER_PULSE
                # ticks 0 .. A + 2 counted: A + 3 = idle_gap x 8 - short
                index, edge, first = long_shape(
                    stim, period, shape, rng.getrandbits(8) | 1, "tick",
                    lambda stim, a, own=own: after_pulse_fits(period)(stim, a + own),
                    lambda at: at >= 16 and (at + 3 + short) % 8 == 0)
                assert own == 0 or lock_kept(stim, stim.ticks[first] + 1, stim.ticks[first + 3]), \
                    f"{grid}: the edge lock released after the idle pulse"
                gap_bits = (first + 3 + short) // 8
                # the settings from cycle 0 on, now that the count is known
                assert stim.cfg_schedule[-1][0] == 0
                stim.cfg = ChCfg(**{**stim.cfg.__dict__, "idle_gap": gap_bits})
                stim.cfg_schedule[-1] = (0, stim.cfg)
                stim.idle(2 * OS)
                label = f"long start gap flag, {kind}, {grid}, idle count {first + 3} for " \
                        f"idle_gap {gap_bits}"
                exp = await run_long_case(dut, stim, label, f"long-gap-{grid}-{own}-{short}",
                                          [(index, edge, first + own, (0,), (7,))])
                if OS != 8:
                    continue
                frame = exp.frames[index]
                assert frame.gap == 1 - short, f"{label}: gap {frame.gap}"
                start_cycle = stim.ticks[first + own + 7] + 1
                if own == 0:
                    # the reserve's re-qualification on tick A + 11 reads 1
                    assert (start_cycle, stim.ticks[first + 11], "A") in exp.long_alts, \
                        f"{label}: reserves {exp.long_alts}"
                else:
                    assert (start_cycle, 7, DATA) in exp.long_starts, \
                        f"{label}: long starts {exp.long_starts}"
                flags[kind].append(frame.gap)
    if OS == 8:
        dut._log.info("long starts after the start edge's tick 2: gap flags from gap_early %s",
                      flags)


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def long_start_edge_in_reserve(dut):
    """cp_rx_long_alt, spec 4.3 ("Long start", "Which edge Y is", START,
    HUNT "Deferred start") and 4.6, target 3: at 8x long starts to START
    with lbase 2 and age 7, which keep the start edge A in reserve:
    LONG_TO_START right behind a frame whose stop bit holds STOP_PULSE_FIVE
    (its first tick five before the start bit's own edge B, the next edge):
    re-qualified on tick B + 6 on the start bit's pulse and two low samples
    (a bare run, voted 0), placed for B, the timestamp the stop pulse's
    edge; LONG_AFTER_PULSE on an idle line and right behind a frame with a
    clean stop bit (only the run after the pulse long, data bit 0 high),
    the pulse's end the next edge B = A + 5: the re-qualification on tick B
    + 6 votes data bit 0's first five samples, 1 at the tick, and the frame
    goes on to DATA placed for A (tcnt 5), the timestamp A's; LONG_NEWEST,
    the same with a low pulse under two ticks on data bit 0's samples 2 to
    4: the re-qualification a bare run of the newest three, settled high by
    the next clock sample, a false start in the cycle after the tick, not a
    turn, no record; LONG_AFTER_PULSE with adopt_i in the cycle W that
    places the start (and in the next) and the channel disabled (cfg_i
    enable 0) from the cycle after the adoptions: the deferral and the
    reserve dropped, nothing recorded; enabled again on the idle line,
    LONG_FALSE (a long start to START, age 2, whose re-qualification reads
    high) is a false start, not turned by a reserve left behind. Each
    followed by an 8N1 frame, twice each. From the inputs and the tick
    grid: the arming tick, the start cycle after it (idle_o 1 there, 0 from
    the next through the re-qualification tick), the re-qualification's
    vote (vote_at), the placement (spec_placement), the false starts; the
    model's record of each reserve and how it ended. Every frame as sent
    with its timestamp, against the model in every cycle, at tick periods
    8.02, 54.254 and 3.3. At 16x (3.3), where the filter passes these start
    bits, the first three, which send frames, as sent and against the
    model."""
    rng = random.Random("uart-rx-long-start-edge-in-reserve")
    await start(dut)
    kinds = ["on B", "turned to A", "turned to A behind a frame"]
    if OS == 8:
        kinds += ["newest", "disabled after 1 adoption", "disabled after 2 adoptions"]
    seen = {kind: 0 for kind in kinds}
    for grid, acc_w, baud_inc in LONG_START_GRIDS[OS]:
        period = (1 << acc_w) / baud_inc
        stim = grid_stimulus(rng, acc_w, baud_inc)
        cases, shapes = [], []
        for kind in kinds * 2:
            data = rng.getrandbits(8) | 1
            after = None
            if kind == "on B":
                *_, index, edge, own, first = long_behind(
                    stim, period, AHEAD_FIVE, LONG_TO_START, data, "early",
                    pulse_fits(period, 2))
                arm, requal = first + 2, first + 6
                cases.append((index, edge, first, (0,), (2,)))
            elif kind.startswith("turned"):
                if kind == "turned to A":
                    index, own, first = long_shape(stim, period, LONG_AFTER_PULSE, data, "tick",
                                                   after_pulse_fits(period))
                else:
                    *_, index, _, own, first = long_behind(stim, period, AHEAD_CLEAN,
                                                           LONG_AFTER_PULSE, data, "tick",
                                                           after_pulse_fits(period))
                arm, requal = first + 7, first + 11
                cases.append((index, own, first, (0,), (7,)))
            elif kind == "newest":
                index, own, first = long_shape(stim, period, LONG_NEWEST, fits=after_pulse_fits(
                    period, lambda stim, a: span_under_two_periods(stim, a + 11, period)))
                arm, requal = first + 7, first + 11
            else:
                adopts = int(kind.split()[2])
                index, own, first = long_shape(stim, period, LONG_AFTER_PULSE, data, "tick",
                                               after_pulse_fits(period), sent=False)
                arm, requal = first + 7, None
                w = stim.ticks[arm] + 1
                stim.adopts |= {w + k for k in range(adopts)}
                stim.cfg_schedule.append((w + adopts, ChCfg(**{**stim.cfg.__dict__,
                                                               "enable": 0})))
                stim.idle(2 * OS)
                stim.set_cfg(enable=1)
                _, after_edge, after = long_shape(stim, period, LONG_FALSE)
            if OS == 8:
                runs = low_runs(stim, own, stim.ticks[first + OS - 1])
                assert arming_tick(stim, runs) == arm, f"{grid}: {kind} armed on " \
                    f"{arming_tick(stim, runs)}, want {arm}"
            shapes.append((kind, index, first, arm, requal, after))
            stim.idle(OS)
            stim.frame(rng.getrandbits(8))
            stim.idle(2 * OS)
        label = f"long start with its start edge in reserve, {grid}"
        exp = await run_long_case(dut, stim, label, f"long-alt-{grid}", cases)
        if OS != 8:
            continue
        ticks = stim.ticks
        reserves = {cycle: (end, how) for cycle, end, how in exp.long_alts}
        false_starts = 0
        for kind, index, first, arm, requal, after in shapes:
            where = f"{label}: {kind} from tick {first}"
            start_cycle = ticks[arm] + 1
            if kind.startswith("disabled"):
                adopts = int(kind.split()[2])
                drop = start_cycle + adopts
                assert reserves.get(start_cycle) == (drop, "dropped") and any(
                    (d["place"], d["end"], d["how"]) == (start_cycle, drop, "disabled")
                    for d in exp.defers), \
                    f"{where}: reserve {reserves.get(start_cycle)}, deferrals {exp.defers}"
                assert ticks[after + 6] in exp.false_starts and \
                    vote_at(exp, stim, after + 6) == 1, \
                    f"{where}: no false start on tick {after + 6} after the enable"
                false_starts += 1
                seen[kind] += 1
                continue
            cycle = ticks[requal]
            vote = vote_at(exp, stim, requal)
            want = {"on B": (0, "B"), "newest": (None, "newest")}.get(kind, (1, "A"))
            assert (vote, reserves.get(start_cycle)) == (want[0], (cycle, want[1])), \
                f"{where}: vote {vote} on tick {requal}, reserve {reserves.get(start_cycle)}"
            assert exp.idle[start_cycle] and not any(
                exp.idle[c] for c in range(start_cycle + 1, cycle + 1)) and \
                exp.state_at(start_cycle + 1) == START and exp.state_at(cycle + 1) == DATA, \
                f"{where}: idle_o {exp.idle[start_cycle:cycle + 2]}"
            if kind == "newest":
                # settled high by the next clock sample: HUNT after it
                assert exp.sync[cycle + 1] == 1 and cycle + 1 in exp.false_starts and \
                    exp.idle[cycle + 2] and not exp.idle[cycle + 1], \
                    f"{where}: false starts {exp.false_starts}"
                false_starts += 1
            else:
                assert exp.frames[index].start_cycle == start_cycle, \
                    f"{where}: started in cycle {exp.frames[index].start_cycle}"
            seen[kind] += 1
        assert len(exp.false_starts) == false_starts, f"{label}: false starts {exp.false_starts}"
    if OS == 8:
        dut._log.info("long starts with the start edge in reserve: %s", seen)
        dut._log.info("cover: cp_rx_long_alt (passed on the next edge, turned to the start "
                      "edge)")


# ------------------------------------------- deferred starts at 8x (spec 2.3, 4.3)
# An adoption cycle W that holds a start places it there (spec 4.3, HUNT,
# "Deferred start"): the start comes in the first cycle without an
# adoption, its samples, timestamp and gap flag those of a start in W,
# whatever ticks the cycles after W hold; a re-qualification tick inside
# the deferral is taken in HUNT, straight to DATA or a false start, in a
# cycle that is no idle point (idle_o 0, adopt_i ignored). Tick grids
# (name, ACC_W, baud_inc) of 2.0, 2.1, 2.5 and 3.1 clocks a tick. W is the
# cycle after a tick at these periods, so the next tick comes floor(P) - 1
# or ceil(P) - 1 cycles after W: in the second of two adoption cycles, in
# the start cycle, or after the deferral. (So W itself holds no tick, and
# one adoption cycle has none.)
# (baud_inc is rounded: at P 2.5 the period lies a hair above 2.5 clocks,
# so that three tick samples five clocks apart lie under 2P there.)
DEFER_GRIDS = [(f"P {period}", 32, round((1 << 32) / period)) for period in (2.0, 2.1, 2.5, 3.1)]
# idle_gap of the deferred-start stimuli, in bit times, and the idle ticks
# ahead of each case (before the tick grid phase it needs), so that the
# idle count of spec 4.3 ("Idle gap") lies on either side of the threshold.
DEFER_IDLE_GAP = 2
DEFER_IDLE = (9, 17)
# Idle ticks searched for a tick grid phase that fits a case: more than the
# grids' own periods in ticks (10 at P 2.1 and 3.1).
DEFER_PHASE_TICKS = 64


# The places of the first tick after W that the tests must reach at 8x:
# (adoption cycles, where, as defer_where names it). One adoption cycle W
# holds no tick at these periods.
DEFER_PLACES = [(1, "a tick in the start cycle"), (1, "no tick in the deferral"),
                (2, "a tick in adoption cycle W+1"), (2, "a tick in the start cycle"),
                (2, "no tick in the deferral")]
# A re-qualification on the first tick after W, inside the deferral.
DEFER_REQUAL_PLACES = [(1, "a tick in the start cycle"),
                       (2, "a tick in adoption cycle W+1, which starts the frame"),
                       (2, "a tick in the start cycle")]
DEFER_FILTER_KINDS = ("clean start", "start pulse", "idle pulse")


def grid_period(acc_w, baud_inc):
    return (1 << acc_w) / baud_inc


def tick_gaps(period):
    """The cycles between two ticks of a constant increment (spec 3)."""
    return sorted({math.floor(period), math.ceil(period)})


def three_sample_pulses_fit(period):
    """Whether three tick samples, from the clock of the first through the
    clock of the third, can lie under 2P apart (spec 4.2, "Pulses under two
    ticks"): where 2P is not a whole number of clocks."""
    return math.floor(2 * period) < 2 * period


def defer_where(adopts, after, end):
    """Where the first tick after W falls, ``after`` cycles after it, for
    ``adopts`` adoption cycles from W on and a deferral that ends ``end``
    cycles after W (its start cycle)."""
    if after > end:
        return "no tick in the deferral"
    if after < adopts:
        return f"a tick in adoption cycle W+{after}" + (", which starts the frame"
                                                         if after == end else "")
    return "a tick in the start cycle"


def defer_categories(period):
    """(adoption cycles, cycles from the flip's tick E to the next tick)
    per deferral a tick grid of ``period`` gives: one per place of the
    first tick after W = E + 1 (defer_where, for a start that ends the
    deferral in the first cycle without an adoption)."""
    out, seen = [], set()
    for adopts in (1, 2):
        for gap in tick_gaps(period):
            where = defer_where(adopts, gap - 1, adopts)
            if (adopts, where) not in seen:
                seen.add((adopts, where))
                out.append((adopts, gap))
    return out


def phase_for(stim, holds, limit=DEFER_PHASE_TICKS):
    """The fewest idle ticks (up to ``limit``) after which ``holds(first
    tick index)`` holds for a case built there, or None: the tick grid is
    fixed, so the phases ahead can be tried without building them."""
    return next((k for k in range(limit) if holds(stim.position + k)), None)


def gap_at(stim, index):
    """Cycles from tick ``index`` to the next tick."""
    return stim._tick(index + 1) - stim._tick(index)


def under_two_periods(stim, first, last, period):
    """A pulse from the clock of tick ``first`` through the clock of tick
    ``last`` lasts under 2P (spec 4.2): its clock samples less one."""
    return stim._tick(last) - stim._tick(first) < 2 * period


class DeferCase:
    """One case of the deferred-start tests, of a ``kind`` (the start bit's
    shape) and named ``label``: the frame ``index`` of
    stim.intended (None: a false start, no frame); ``edge`` the cycle of
    the falling edge its timestamp takes; ``flip`` the index of the last
    tick before its start cycle W on the line without adoptions (W is that
    tick's cycle + 1: the filter's flip, the long start's arming tick or
    the false start before it, spec 4.3); ``adopts`` the adoption cycles from W on; at 8x
    ``requal`` the index of its re-qualification tick where a lead of 3
    puts it on the first tick after W, or where the adoptions reach it or
    a reserve (below) names it (plan: taken in the deferral only where it
    comes in one of its cycles), ``fails`` whether that reads high (a
    false start), ``late`` whether that vote is left to the next clock
    sample (a false start then comes in the cycle after the tick), ``firm``
    whether W itself starts straight to DATA (a long start to DATA);
    ``placed`` (reference tick index, offset, est) for check_placements on
    the line without adoptions, None where spec_placement does not apply
    (a start right after a false start); ``reserve`` "A" or "B" for a long
    start that keeps its start edge in reserve (spec 4.3, "Which edge Y
    is"), its re-qualification on tick ``requal`` turning it to the start
    edge A or passing on the next edge B (in START where the deferral ends
    before that tick)."""

    def __init__(self, kind, label, index, edge, flip, adopts, requal=None, fails=False,
                 firm=False, placed=None, late=False, reserve=None):
        self.kind, self.label, self.index, self.edge = kind, label, index, edge
        self.flip, self.adopts = flip, adopts
        self.requal, self.fails, self.firm, self.placed = requal, fails, firm, placed
        self.late, self.reserve = late, reserve
        self.w = None

    def plan(self, ticks):
        """Spec 4.3 at 8x from the tick grid: (W, the cycle that ends the
        deferral, how it ends: "START" in the first cycle without an
        adoption, "DATA" straight to DATA on the re-qualification tick (W
        itself for a long start to DATA), "false" a false start there,
        "late false" straight to DATA there and a false start in the next
        cycle; where the first tick after W falls)."""
        w = ticks[self.flip] + 1
        if self.firm:
            end, how = w, "DATA"
        elif self.requal is not None and ticks[self.requal] <= w + self.adopts:
            end = ticks[self.requal]
            how = ("late false" if self.late else "false") if self.fails else "DATA"
        else:
            end, how = w + self.adopts, "START"
        after = ticks[bisect_left(ticks, w + 1)] - w
        return w, end, how, defer_where(self.adopts, after, end - w)


class DutRecord:
    """The DUT's outputs of one run of drive_recorded: idle_o per cycle, the
    done_o cycles, the frames the packer took (frame_o) in order, and
    ``mismatches`` [(cycle, what)] where an output differed from the
    model."""

    def __init__(self):
        self.idle, self.done, self.frames, self.mismatches = [], [], [], []

    def by_ts(self):
        """{timestamp: (frame, its done_o cycle)}; a one-stop frame's k-th
        record completed on the k-th done_o (no ts_clear here)."""
        done = self.done + [None] * (len(self.frames) - len(self.done))
        return {frame.ts: (frame, cycle) for frame, cycle in zip(self.frames, done)}


async def drive_recorded(dut, exp, label):
    """drive() that records what the DUT gives (DutRecord) and collects
    every output that differs from the model in a cycle instead of
    stopping there, so that the DUT's frames can be judged against the
    bytes sent apart from the model."""
    rec = DutRecord()
    await drive(dut, exp, label, rec=rec)
    return rec


def defer_stimulus(rng, acc_w, baud_inc):
    stim = GridStimulus(rng, acc_w, baud_inc)
    stim.set_cfg(data_bits=8, parity=PAR_NONE, two_stop=0, idle_gap=DEFER_IDLE_GAP)
    stim.idle(2 * OS)
    return stim


def defer_place(stim, holds, what, unreachable):
    """Random idle ticks (DEFER_IDLE), then the fewest more after which
    ``holds`` fits the case; False (and ``what`` noted in
    ``unreachable``) where no phase of the tick grid fits it."""
    stim.idle(stim.rng.randint(*DEFER_IDLE))
    more = phase_for(stim, holds)
    if more is None:
        unreachable.append(what)
        return False
    stim.idle(more)
    return True


def check_defer_cases_meant(stim, plain, label, cases):
    """At 8x, on the line without adoptions (the model's run, spec 4.3 and
    4.6 from the inputs): each frame of ``cases`` starts in W, the cycle
    after its tick ``flip``, and is placed where spec_placement puts it
    (check_placements: for the reference tick named, with the est or base
    named); a false start comes on its re-qualification tick, or in the
    cycle after it for a vote left to the next clock sample; for those
    (REQUAL_LATE) the false start before W on its tick, and the votes of
    the re-qualification from the inputs: a bare run of the newest three."""
    by_edge = {f.edge_cycle: f for f in plain.frames}
    placements = []
    for case in cases:
        w = stim.ticks[case.flip] + 1
        requal = None if case.requal is None else stim.ticks[case.requal]
        if case.late:
            ticks = stim.ticks[case.requal - 4:case.requal + 1]
            votes = [plain.sync[c] for c in ticks]
            assert stim.ticks[case.flip] in plain.false_starts and votes == [0, 0, 1, 1, 1] \
                and not plain.sync[ticks[2] - 1] and plain.sync[requal + 1] == case.fails, \
                f"{label}: {case.label}: not the vote meant {votes}, false starts " \
                f"{plain.false_starts}"
        if case.index is None:
            at = requal + 1 if case.late else requal
            assert at in plain.false_starts, \
                f"{label}: {case.label}: no false start in cycle {at}"
            continue
        frame = by_edge.get(case.edge)
        assert frame is not None and frame.start_cycle == w, \
            f"{label}: {case.label}: started in cycle {frame and frame.start_cycle}, spec {w}"
        if case.placed is None:
            continue
        reference, offset, est = case.placed
        placements.append((plain.frames.index(frame), case.edge, reference, (offset,), (est,)))
    check_placements(plain, stim, label, placements)


def check_defer_run(stim, cases, ref, rec, label):
    """Per case, how the DUT's run with the adoptions (``rec``) differs from
    the bytes sent, from its own run on the line without them (``ref``) and,
    at 8x, from spec 4.3's deferral (idle_o from W through the cycle after
    the deferral ends): {case label: [what]}, and frames of no case under
    "``label``: frames of no case". Without the adoptions each frame must
    come as sent as well, so that the reference is right."""
    failures = {}
    extra = f"{label}: frames of no case"
    for run, record in (("without adoptions", ref), ("with them", rec)):
        if len(record.by_ts()) != len(record.frames) or len(record.done) != len(record.frames):
            failures.setdefault(extra, []).append(
                f"{run}: {len(record.frames)} frames, {len(record.by_ts())} timestamps, "
                f"{len(record.done)} done_o")
    ref_frames, got_frames = ref.by_ts(), rec.by_ts()
    known = set()
    for case in cases:
        what = failures.setdefault(case.label, [])
        if case.index is not None:
            data, kind = stim.intended[case.index]
            ts = ts_of(stim.start_edges[case.index])
            known.add(ts)
            for run, frames in (("without adoptions", ref_frames), ("with them", got_frames)):
                frame, _ = frames.get(ts, (None, None))
                if frame is None:
                    what.append(f"{run}: no frame with the timestamp of cycle "
                                f"{stim.start_edges[case.index]}")
                elif (frame.data, frame.parity_err, frame.framing_err, frame.brk) != \
                        (data, 0, 0, 0) or kind != "ok":
                    what.append(f"{run}: data {frame.data:#x} flags {frame.parity_err}"
                                f"{frame.framing_err}{frame.brk}, sent {data:#x}")
            if ts in ref_frames and ts in got_frames:
                (want, want_done), (got, got_done) = ref_frames[ts], got_frames[ts]
                fields = ["data", "parity_err", "framing_err", "brk"]
                if OS == 8:
                    # the same idle count and stop strobe: the gap flag, the
                    # hit taken at the strobe, and its cycle (at 16x a
                    # deferral can move the frame, and the idle count
                    # before the next, by a tick)
                    fields += ["gap", "trigger"]
                    if got_done != want_done:
                        what.append(f"stop strobe in cycle {got_done}, {want_done} without "
                                    "the adoptions")
                for name in fields:
                    if getattr(got, name) != getattr(want, name):
                        what.append(f"{name} {getattr(got, name)}, {getattr(want, name)} "
                                    "without the adoptions")
        if OS == 8:
            w, end, how, _ = case.plan(stim.ticks)
            idle = rec.idle
            want = [1] * (end - w) + {"START": [1, 0], "DATA": [0, 0], "false": [0, 1],
                                      "late false": [0, 0, 1]}[how]
            got = idle[w:w + len(want)]
            if got != want:
                what.append(f"idle_o {got} in cycles {w}..{w + len(want) - 1}, spec {want} "
                            f"({how})")
            if how in ("false", "late false") and any(
                    f.ts == ts_of(case.edge) for frames in (ref_frames, got_frames)
                    for f, _ in frames.values()):
                what.append("a frame from a false start")
        if not what:
            del failures[case.label]
    for run, frames in (("without adoptions", ref_frames), ("with them", got_frames)):
        for ts, (frame, _) in frames.items():
            if ts not in known:
                failures.setdefault(extra, []).append(f"{run}: data {frame.data:#x} ts {ts:#x}")
    return failures


def mismatches_by_case(cases, mismatches, label):
    """Model mismatches [(cycle, what)] per case: the case whose edge is the
    last at or before the cycle ("``label``: before the first case")."""
    edges = sorted((case.edge, case.label) for case in cases)
    out = {}
    for cycle, what in mismatches:
        k = bisect_left([edge for edge, _ in edges], cycle + 1) - 1
        name = edges[k][1] if k >= 0 else f"{label}: before the first case"
        out.setdefault(name, []).append(f"cycle {cycle}: {what}")
    return out


class DeferResults:
    """The outcome of one deferred-start test over its tick grids: the
    cases run, those whose DUT frames or idle_o are not as the bytes sent,
    the line without the adoptions and spec 4.3 give, and those with a
    model mismatch (told apart, so that a model behind the spec shows as
    such), and the combinations no tick grid phase reaches."""

    def __init__(self, name):
        self.name = name
        self.cases, self.failures, self.model, self.unreachable = [], {}, {}, []
        self.deferred_ticks = set()
        # at 8x (kind, adoption cycles, how the deferral ends, where the
        # first tick after W falls) of every case run
        self.reached = set()

    async def run(self, dut, stim, cases, label, seed):
        """The line without adoptions (model and DUT), the cases meant on
        it at 8x, then with adopt_i in each case's adoption cycles (at 16x
        from the model's start cycle); both runs against the model in every
        cycle, the second against the first and the bytes sent."""
        assert not stim.adopts
        plain = stim.build(random.Random(f"{seed}-handshake"))
        assert len(plain.frames) == sum(1 for c in cases if c.index is not None), \
            f"{label}: {len(plain.frames)} frames without adoptions"
        by_edge = {f.edge_cycle: f for f in plain.frames}
        for case in cases:
            if OS == 8:
                case.w, end, how, where = case.plan(stim.ticks)
                case.label += f", {where}"
                self.reached.add((case.kind, case.adopts, how, where))
                if where != "no tick in the deferral":
                    self.deferred_ticks.add(case.label)
            elif case.index is None:
                case.w = stim.ticks[case.flip] + 1
            else:
                case.w = by_edge[case.edge].start_cycle
        if OS == 8:
            check_defer_cases_meant(stim, plain, label, cases)
        ref = await drive_recorded(dut, plain, f"{label}, without adoptions")
        await release(dut)
        stim.adopts = {case.w + k for case in cases for k in range(case.adopts)}
        exp = stim.build(random.Random(f"{seed}-handshake"))
        rec = await drive_recorded(dut, exp, label)
        await release(dut)
        failures = check_defer_run(stim, cases, ref, rec, label)
        # the model's reserves: placed in W, ended on the re-qualification
        # tick as named, on both lines
        for case in cases:
            if OS != 8 or case.reserve is None:
                continue
            want = (case.w, stim.ticks[case.requal], case.reserve)
            for run, line in (("without adoptions", plain), ("with them", exp)):
                if want not in line.long_alts:
                    failures.setdefault(case.label, []).append(
                        f"{run}: model reserves {line.long_alts}, want {want}")
        model = mismatches_by_case(cases, [(c, f"without adoptions: {w}")
                                           for c, w in ref.mismatches] + rec.mismatches, label)
        self.cases += [case.label for case in cases]
        self.failures.update(failures)
        self.model.update(model)
        dut._log.info("%s: %d cases, %d not as sent or not as without the adoptions, %d with a "
                      "model mismatch", label, len(cases), len(failures), len(model))

    def finish(self, dut, required, required_how=()):
        """Logs and asserts: at 8x every (kind, adoption cycles, how, where)
        of ``required`` reached (how None: any) and every (kind, how) of
        ``required_how`` with any adoption cycles and place, every case as
        sent and as without the adoptions, and none with a model
        mismatch."""
        if OS == 8:
            missing = [want for want in required if not any(
                (kind, adopts, where) == (want[0], want[1], want[3]) and
                want[2] in (None, how) for kind, adopts, how, where in self.reached)]
            missing += [want for want in required_how if not any(
                (kind, how) == want for kind, _, how, _ in self.reached)]
            assert not missing, f"{self.name}: not reached {missing}; no tick grid phase " \
                                f"fits {self.unreachable}"
        for what, cases in (("not as sent, not as without the adoptions or not as spec 4.3 "
                             "defers them", self.failures),
                            ("with a model mismatch", self.model)):
            dut._log.info("%s: %d of %d cases %s%s", self.name,
                          sum(1 for case in cases if case in self.cases), len(self.cases), what,
                          "" if set(cases) <= set(self.cases) else ", and frames of no case")
            for case, items in cases.items():
                tick = " [a tick in the deferral]" if case in self.deferred_ticks else ""
                dut._log.info("  %s%s: %s", case, tick, "; ".join(items[:3]))
        if OS == 8:
            held = [case for case in self.cases if case in self.deferred_ticks]
            dut._log.info("%s: %d cases with a tick in the deferral, %d of them failing; %d "
                          "failing without one", self.name, len(held),
                          sum(1 for case in held if case in self.failures),
                          sum(1 for case in self.failures
                              if case in self.cases and case not in self.deferred_ticks))
            for case in held:
                if case not in self.failures:
                    dut._log.info("  a tick in the deferral, as without the adoptions: %s", case)
        if self.unreachable:
            dut._log.info("%s: no tick grid phase fits %s", self.name, self.unreachable)
        assert not self.failures, \
            f"{self.name}: {len(self.failures)} cases not as sent or not as without the " \
            f"adoptions: {sorted(self.failures)}"
        assert not self.model, \
            f"{self.name}: {len(self.model)} cases with a model mismatch: {sorted(self.model)}"


def defer_label(grid, what, adopts, period_gap):
    return f"{grid}: {what}, {adopts} adoption cycle{'s' * (adopts > 1)}, " \
           f"next tick {period_gap} cycles after the flip's"


def pulse_byte(rng, position, first, count, level):
    """A random byte whose frame position ``position`` (1..8, a data bit) is
    at ``level``, and so is the neighbouring position on a side that a
    pulse on tick samples ``first`` .. ``first`` + ``count`` - 1 of it
    touches: the pulse then has the bit's own level on both sides."""
    bits = [0] + [rng.getrandbits(1) for _ in range(8)] + [1]
    bits[position] = level
    if first == 0:
        bits[position - 1] = level
    if first + count == OS:
        bits[position + 1] = level
    assert bits[0] == 0 and bits[9] == 1, (position, first, count, level)
    return sum(bit << k for k, bit in enumerate(bits[1:9]))


def data_pulse_positions(first, count, level):
    """Data bits (frame positions) whose pulse on samples ``first`` ..
    has the bit's own level on both sides (pulse_byte): not next to the
    start bit for a high bit's pulse from its first sample, nor the stop
    bit for a low bit's to its last."""
    return [m for m in range(1, 9) if not (first == 0 and level == 1 and m == 1)
            and not (first + count == OS and level == 0 and m == 8)]


# Start bits with a pulse under two ticks whose start the filter's flip
# brings (spec 4.2, 4.3): (name, the pulse in the start bit as in
# grid_frame, whether the start edge falls on its first tick's clock, the
# flip's tick E from the first tick A, (offset from A, est) of the
# placement of spec 4.3). High on one to three tick samples from sample 1:
# the flip two to four ticks late, the samples placed within two ticks
# after A (est 4); high on sample 2 after an edge on A's clock (its run
# before the pulse not long, spec 4.6, so no long start comes first): the
# flip two ticks late; one clock high after sample 2 after an edge on A's
# clock, which abandons the flip waiting for it: the flip on sample 3 (est
# 3), where the tick grid keeps the run before it not long; high on
# samples 3 to 5 after the flip on sample 2.
DEFER_START_PULSES = [
    ("high on start samples 1-3", (1, 3), False, 6, (2, 4)),
    ("high on start samples 1-2", (1, 2), False, 5, (1, 4)),
    ("high on start sample 1", (1, 1), False, 4, (0, 4)),
    ("high on start sample 2", (2, 1), True, 4, (0, 4)),
    ("high one clock after start sample 2", (2, 0), True, 3, (0, 3)),
    ("high on start samples 3-5", (3, 3), False, 2, (0, 2)),
]
# Low pulses on an idle line just before the start edge B (spec 4.3,
# margins: placed -3..0 from B): (tick samples of the pulse, from the clock
# of its first through the clock of its last; then one tick sample high;
# the flip's tick E from B's first tick; the placement's offset from it,
# est). The pulse's fall is the start edge of spec 4.4 and the frame's
# timestamp (the high run after it keeps the edge lock).
DEFER_IDLE_PULSES = [(2, 1, -3, 4), (1, 2, -2, 4)]


def defer_filter_frame(stim, data, start_pulse=None, on_tick=False, data_pulse=None):
    """An 8N1 frame on a high line from tick stim.position, as grid_frame
    builds it (``start_pulse`` in its start bit, ``data_pulse`` (position,
    (first, count)) in a data bit), its start edge on its first tick's
    clock with ``on_tick``. Returns (its index, its start edge, its first
    tick)."""
    pulses = {}
    if start_pulse is not None:
        pulses[0] = start_pulse
    if data_pulse is not None:
        pulses[data_pulse[0]] = data_pulse[1]
    start_at = stim._tick(stim.position) if on_tick else None
    edge, first, _ = grid_frame(stim, data, pulses, start_at, placed=False)
    return len(stim.intended) - 1, edge, first


def start_pulse_fits(stim, first, pulse, on_tick, period):
    """The start-bit pulse of DEFER_START_PULSES fits the tick grid from
    tick ``first``: under 2P; a one-clock pulse with a free clock before
    the next tick; at 8x the low run from an edge on the first tick's clock
    to the pulse not long (spec 4.6), which would start the frame on the
    long start before the flip."""
    at, count = pulse
    if count == 0:
        if gap_at(stim, first + at) < 3:
            return False
    elif not under_two_periods(stim, first + at, first + at + count - 1, period):
        return False
    if OS == 8 and on_tick:
        end = stim._tick(first + at) + (1 if count == 0 else 0) - 1
        return not run_is_long(stim, stim._tick(first), end)
    return True


async def deferred_filter_cases(dut, results, grid, acc_w, baud_inc, rng, seed):
    """The cases of deferred_filter_start on one tick grid."""
    period = grid_period(acc_w, baud_inc)
    stim = defer_stimulus(rng, acc_w, baud_inc)
    cases = []
    count = 3 if three_sample_pulses_fit(period) else 2
    # at 16x, every other place of the pulse in the bit
    firsts = range(0, OS - count + 1, OS // 8)
    for adopts, gap in defer_categories(period):
        # clean start bits (the flip on tick A + 2), a pulse in a data bit
        for level in (1, 0):
            for first in firsts:
                what = f"clean start, {'low' if level else 'high'} pulse on samples " \
                       f"{first}-{first + count - 1} of a data bit"
                label = defer_label(grid, what, adopts, gap)
                stim.idle(rng.randint(*DEFER_IDLE))
                # the data bit: a random one of those that some phase fits
                positions = data_pulse_positions(first, count, level)
                rng.shuffle(positions)
                for position in positions:
                    def holds(a, position=position, first=first):
                        base = a + OS * position + first
                        return gap_at(stim, a + 2) == gap and \
                            under_two_periods(stim, base, base + count - 1, period)
                    more = phase_for(stim, holds)
                    if more is not None:
                        break
                else:
                    results.unreachable.append(label)
                    continue
                stim.idle(more)
                label = label.replace("a data bit", f"frame position {position}")
                index, edge, first_tick = defer_filter_frame(
                    stim, pulse_byte(rng, position, first, count, level),
                    data_pulse=(position, (first, count)))
                cases.append(DeferCase("clean start", label, index, edge, first_tick + 2, adopts,
                                       placed=(first_tick, 0, 2)))
        # start bits with a pulse (DEFER_START_PULSES), clean data bits
        for what, pulse, on_tick, flip, (offset, est) in DEFER_START_PULSES:
            def holds(a, pulse=pulse, on_tick=on_tick, flip=flip):
                return gap_at(stim, a + flip) == gap and \
                    start_pulse_fits(stim, a, pulse, on_tick, period)
            label = defer_label(grid, what, adopts, gap)
            if not defer_place(stim, holds, label, results.unreachable):
                continue
            index, edge, first_tick = defer_filter_frame(stim, rng.getrandbits(8), pulse,
                                                         on_tick)
            cases.append(DeferCase("start pulse", label, index, edge, first_tick + flip, adopts,
                                   placed=(first_tick, offset, est)))
        # a low pulse on the idle line just before the start edge
        for samples, flip, offset, est in DEFER_IDLE_PULSES:
            what = f"low pulse on {samples} tick samples, one high, then the start edge"
            label = defer_label(grid, what, adopts, gap)
            if not defer_place(stim, lambda a, s=samples, f=flip: gap_at(stim, a + s + 1 + f)
                               == gap, label, results.unreachable):
                continue
            fall = stim._tick(stim.position)
            stim.hold(0, samples, at=fall)
            rise = stim._tick(stim.position - 1) + 1
            stim.hold(1, 1, at=rise)
            index, own_edge, first_tick = defer_filter_frame(stim, rng.getrandbits(8))
            assert lock_kept(stim, rise, own_edge), f"{label}: the edge lock released"
            stim.start_edges[-1] = fall
            cases.append(DeferCase("idle pulse", label, index, fall, first_tick + flip, adopts,
                                   placed=(first_tick, offset, est)))
    stim.idle(2 * OS)
    await results.run(dut, stim, cases, grid, f"{seed}-{grid}")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def deferred_filter_start(dut):
    """cp_rx_defer_tick, spec 2.3 ("Adoption wins over a start") and 4.3
    (HUNT, "Deferred start"), target 3: at tick periods of 2.0, 2.1, 2.5
    and 3.1 clocks, 8N1 frames on an idle line whose start the glitch
    filter's flip brings, with adopt_i in the cycle W after the flip's
    tick and in the next (one or two adoption cycles), on the tick grid
    phases that put the next tick in the second adoption cycle, in the
    start cycle, or after the deferral (defer_categories; W itself holds
    no tick at these periods). Each with a pulse under two ticks on tick
    samples first .. first + 2 (two where three never lie under 2P) of a
    data bit of either level, for every place of it in the bit (first 0
    to OS - 3; the bit's level on both sides of it), or with a start bit
    that holds one (DEFER_START_PULSES: the flip up to four ticks late,
    or after it) or a low pulse on the idle line just before the start
    edge (DEFER_IDLE_PULSES, placed up to three ticks before it). On the
    line without adoptions, from the inputs: each frame starts in the
    cycle after its flip's tick and is placed where spec 4.3 places it.
    With them: each frame as sent, and its data, flags, timestamp, gap
    flag, hit and stop strobe cycle those of the same line without the
    adoptions (the DUT's own run of it, whose frames are checked against
    the bytes sent as well); idle_o 1 from W through the start cycle, the
    first without an adoption, and 0 after it. Both runs against the model
    in every cycle; model mismatches are reported apart from the rest. At
    16x the same stimuli, adopt_i from the model's start cycle, as sent
    and as without the adoptions (data, flags, timestamp; a deferral there
    can move a frame by a tick, and with it the idle count before the
    next)."""
    rng = random.Random("uart-rx-deferred-filter-start")
    await start(dut)
    results = DeferResults("deferred filter start")
    for grid, acc_w, baud_inc in DEFER_GRIDS:
        await deferred_filter_cases(dut, results, grid, acc_w, baud_inc, rng,
                                    "deferred-filter-start")
    results.finish(dut, [(kind, adopts, "START", where) for kind in DEFER_FILTER_KINDS
                         for adopts, where in DEFER_PLACES])
    if OS == 8:
        dut._log.info("cover: cp_rx_defer_tick (a tick in a later adoption cycle, in the start "
                      "cycle)")


# Long starts (spec 4.3, "Long start") on a 7-sample start bit, as
# long_shape builds them: to START, a high pulse under two ticks on its
# samples 2 to 4 (2 to 3 where three tick samples never lie under 2P), the
# low run before it from the first clock after the tick before A long, so
# that long_start arms on tick A + 2 (base 2); where three tick samples lie
# under 2P, to DATA, LONG_AFTER_PULSE behind a frame with AHEAD_SHORT (the
# first of each pair) or AHEAD_ON_S (base 7, armed on tick B + 7), and the
# two that keep the start edge in reserve (long_start_edge_in_reserve):
# LONG_TO_START right behind a frame with AHEAD_FIVE (armed on tick B + 2,
# its re-qualification on tick B + 6 on the next edge B, placed for B), and
# LONG_AFTER_PULSE on an idle line (armed on tick A + 7, its
# re-qualification on tick A + 11 reading data bit 0 high: placed for A).
def long_to_start_shape(count):
    return [(0, 2, "early"), (1, count, "tick"), (0, OS - 3 - count, "early")]


def ahead_case(label, ahead):
    """The DeferCase of the frame ahead of a case (frame_then_long's first
    three values): no adoption, its start the filter's flip on its third low
    tick sample, placed for its first (est 2)."""
    index, edge, first = ahead
    return DeferCase("frame ahead", f"{label}: the frame ahead", index, edge, first + 2, 0,
                     placed=(first, 0, 2))


async def deferred_long_cases(dut, results, grid, acc_w, baud_inc, rng, seed):
    """The cases of deferred_long_start on one tick grid."""
    period = grid_period(acc_w, baud_inc)
    stim = defer_stimulus(rng, acc_w, baud_inc)
    cases = []
    def to_start_fits(a, count):
        # the pulse under 2P; the run before it long after tick A + 1, by
        # the clock before tick A + 2 (spec 4.6): armed on tick A + 2
        n = long_from(stim, stim._tick(a - 1) + 1, stim._tick(a + 2) - 1)
        return under_two_periods(stim, a + 2, a + 1 + count, period) and n is not None and \
            n > stim._tick(a + 1)

    def armed(label, own, first, arm):
        runs = low_runs(stim, own, stim.ticks[first + OS - 1])
        assert OS == 16 or arming_tick(stim, runs) == first + arm, f"{label}: armed"

    for repeat in range(2):
        for adopts, gap in defer_categories(period):
            # a pulse on three tick samples where one fits the phase, else on two
            label = defer_label(grid, "long start to START (base 2)", adopts, gap) + \
                f" #{repeat}"
            stim.idle(rng.randint(*DEFER_IDLE))
            for count in (3, 2):
                more = phase_for(stim, lambda a: gap_at(stim, a + 2) == gap and
                                 to_start_fits(a, count))
                if more is not None:
                    break
            else:
                results.unreachable.append(label)
            if more is not None:
                stim.idle(more)
                label = label.replace("(base 2)", f"(base 2), high on start samples "
                                                  f"2-{1 + count}")
                index, edge, first = long_shape(stim, period, long_to_start_shape(count),
                                                rng.getrandbits(8) | 1)
                armed(label, edge, first, 2)
                cases.append(DeferCase("long to START", label, index, edge, first + 2, adopts,
                                       placed=(first, 0, 2)))
            # the start edge in reserve: passed on the next edge B, turned to A
            on_b = defer_label(grid, "long start on the next edge B, the stop pulse's edge in "
                                     "reserve", adopts, gap) + f" #{repeat}"
            to_a = defer_label(grid, "long start turned to the start edge A", adopts, gap) + \
                f" #{repeat}"
            if not three_sample_pulses_fit(period):
                results.unreachable += [on_b, to_a]
                continue
            stim.idle(rng.randint(*DEFER_IDLE))
            for count in (3, 2):
                more = phase_for(stim, ahead_fits(stim, period, AHEAD_FIVE,
                                                  lambda stim, b: gap_at(stim, b + 2) == gap
                                                  and to_start_fits(b, count)))
                if more is not None:
                    break
            else:
                results.unreachable.append(on_b)
            if more is not None:
                stim.idle(more)
                on_b += f", high on start samples 2-{1 + count}"
                *ahead, index, edge, own, first = frame_then_long(
                    stim, AHEAD_FIVE, long_to_start_shape(count), rng.getrandbits(8) | 1)
                armed(on_b, own, first, 2)
                cases += [ahead_case(on_b, ahead),
                          DeferCase("long alt B", on_b, index, edge, first + 2, adopts,
                                    requal=first + 6, placed=(first, 0, 2), reserve="B")]
            if defer_place(stim, lambda a: gap_at(stim, a + 7) == gap and
                           after_pulse_fits(period)(stim, a), to_a, results.unreachable):
                index, edge, first = long_shape(stim, period, LONG_AFTER_PULSE,
                                                rng.getrandbits(8) | 1, "tick")
                armed(to_a, edge, first, 7)
                cases.append(DeferCase("long alt A", to_a, index, edge, first + 7, adopts,
                                       requal=first + 11, placed=(first, 0, 7), reserve="A"))
        # straight to DATA in W: never deferred, adopt_i there changes nothing
        for adopts in (1, 2):
            what = "long start to DATA (base 7), adopt_i in its start cycle W"
            label = f"{grid}: {what}" + (" and the next" if adopts > 1 else "") + f" #{repeat}"
            if not three_sample_pulses_fit(period):
                results.unreachable.append(label)
                continue
            stop = (AHEAD_SHORT, AHEAD_ON_S)[repeat]
            if defer_place(stim, ahead_fits(stim, period, stop, after_pulse_fits(period)), label,
                           results.unreachable):
                *ahead, index, edge, own, first = frame_then_long(
                    stim, stop, LONG_AFTER_PULSE, rng.getrandbits(8) | 1, "tick")
                armed(label, own, first, 7)
                cases += [ahead_case(label, ahead),
                          DeferCase("long to DATA", label, index, edge, first + 7, adopts,
                                    firm=True, placed=(first, 0, 7))]
    stim.idle(2 * OS)
    await results.run(dut, stim, cases, grid, f"{seed}-{grid}")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def deferred_long_start(dut):
    """cp_rx_long_adopt, cp_rx_long_alt (deferred) and cp_rx_start_firm (a
    long start to DATA), spec 2.3, 4.3 ("Deferred start", "Long start",
    "Which edge Y is") and 4.6: at tick periods of 2.0, 2.1, 2.5 and 3.1
    clocks, 8N1 frames with data bit 0 high whose 7-sample start bit holds
    a high pulse under two ticks that the filter does not pass before the
    long start: to START (base 2, armed on tick A + 2), with adopt_i in the
    cycle W after the arming tick and in the next, on the tick grid phases
    that put the next tick in the second adoption cycle, in the start
    cycle, or after the deferral, twice each; where three tick samples lie
    under 2P (P 2.1, 2.5 and 3.1), the same for the two long starts to
    START that keep the start edge in reserve (the re-qualification, in
    START after the deferral, passing on the next edge B, and reading data
    bit 0 high: turned to DATA placed for A), and to DATA (LONG_AFTER_PULSE
    behind a stop pulse, base 7, armed on tick B + 7) with adopt_i in its
    start cycle W and in the next: W is no idle point (idle_o 0), it starts
    the frame whatever adopt_i. From the clock samples and the tick grid
    (spec 4.6): the arming tick; on the line without adoptions the start in
    the cycle after it, placed for A or B as named, the frames ahead placed
    for their first low tick sample. With the adoptions each frame as sent,
    and its data, flags, timestamp, gap flag, hit and stop strobe cycle
    those of the line without them (the DUT's own run of it, checked
    against the bytes sent too); idle_o as spec 4.3 defers the start, or 0
    in W for the start to DATA. Both runs against the model in every cycle,
    model mismatches reported apart. At 16x, where the filter passes these
    start bits, the same stimuli with adopt_i from the model's start cycle,
    as sent and as without the adoptions (data, flags, timestamp)."""
    rng = random.Random("uart-rx-deferred-long-start")
    await start(dut)
    results = DeferResults("deferred long start")
    for grid, acc_w, baud_inc in DEFER_GRIDS:
        await deferred_long_cases(dut, results, grid, acc_w, baud_inc, rng,
                                  "deferred-long-start")
    results.finish(dut, [(kind, adopts, "START", where)
                         for kind in ("long to START", "long alt B", "long alt A")
                         for adopts, where in DEFER_PLACES] +
                   [("long to DATA", adopts, "DATA", "no tick in the deferral")
                    for adopts in (1, 2)])
    if OS == 8:
        dut._log.info("cover: cp_rx_long_adopt, cp_rx_long_alt (deferred), cp_rx_start_firm (a "
                      "long start to DATA)")


# A long start to START placed with a lead of 3 (base 5), its
# re-qualification on the first tick after W (spec 4.3, "Long start"),
# behind a frame with AHEAD_SHORT (the first of each pair) or AHEAD_ON_S, so
# that the start bit's edge B is the next edge and the falls after it third
# edges (next_age follows none of them): low on tick sample B from the first
# clock after the tick before, high on B + 1 and B + 2 (a high run the edge
# lock keeps), low from the first clock after B + 2 to the clock before B +
# 5, a run that turns long after tick B + 4 (spec 4.6), high on B + 5 from
# its clock: armed on tick B + 5, base 5. The re-qualification on tick B + 6
# votes B + 2 .. B + 6: low on B + 6 passes it (then low through B + 7, data
# bits from B + 8), high fails it (a false start; the line stays high).
# Neither this vote nor that of the flip five ticks late is ever a bare run
# of the newest three (spec 4.3): here three low votes B + 4 .. B + 6 after
# a high clock, or three high ones after B + 2 and B + 3 low, leave no low
# run long by tick B + 5; there the flip on E needs E - 2 .. E low.
REQUAL_LONG_PASS = [(0, 1, "early"), (1, 2, "early"), (0, 2, "early"), (1, 1, "tick"),
                    (0, 2, "early")]
REQUAL_LONG_FAIL = [(0, 1, "early"), (1, 2, "early"), (0, 2, "early"), (1, 3 * OS, "tick")]
# A start on a line still low right after a false start, placed with a
# lead of 3, its re-qualification a vote left to the next clock sample
# (spec 4.3, "Sampling at OVERSAMPLE = 8"), as long_shape builds it: low on
# tick sample A from its clock, high on A + 1, low on A + 2 and A + 3, high
# on A + 4 (each from the first clock after the tick before), low on A + 5
# and A + 6 from A + 5's clock, high on A + 7 .. A + 9 from A + 7's clock;
# no low run long (spec 4.6). The filter flips on A + 6: a start with est 4
# (lead 2) whose re-qualification on A + 8 reads high (votes 1, 0, 0, 1,
# 1), a false start; the line is still low in the next cycle, W, which
# starts again for the start edge eight ticks back (the ages read capped at
# seven: est 5, lead 3). Its re-qualification on A + 9 votes 0, 0, 1, 1, 1
# after a low clock before A + 7: a bare run of the newest three, settled by
# the clock after A + 9: low (then low through A + 10, data bits from A +
# 11) straight to DATA, high a false start in the next cycle.
REQUAL_LATE = [(0, 1, "tick"), (1, 1, "early"), (0, 2, "early"), (1, 1, "early"), (0, 2, "tick")]
REQUAL_LATE_PASS = REQUAL_LATE + [(1, 3, "tick"), (0, 1, "early")]
REQUAL_LATE_FAIL = REQUAL_LATE + [(1, 3 * OS, "tick")]
# The two long starts that keep the start edge in reserve (deferred_long_cases)
# with adopt_i from W through the cycle of their re-qualification tick
# (tick B + 6, four ticks after the arming tick B + 2): the deferral takes
# the re-qualification in HUNT, passed on the next edge B or read 1 and
# turned to DATA placed for A (spec 4.3, HUNT "Deferred start"). At 8x
# only, where three tick samples lie under 2P.
REQUAL_ALT_KINDS = ("alt B in HUNT", "alt A in HUNT")


async def deferred_requal_cases(dut, results, grid, acc_w, baud_inc, rng, seed):
    """The cases of deferred_requal_in_hunt on one tick grid."""
    period = grid_period(acc_w, baud_inc)
    stim = defer_stimulus(rng, acc_w, baud_inc)
    cases = []

    def five_late_fits(a):
        # the pulse under 2P, the low run before it not long (no long start
        # before the flip on tick A + 7)
        begin, end = pulse_span(stim, a, FLIP_FIVE_LATE_PULSE)
        return end - begin - 1 < 2 * period and \
            not run_is_long(stim, stim._tick(a), stim._tick(a + 2))

    def long_fits(stim, b):
        n = long_from(stim, stim._tick(b + 2) + 1, stim._tick(b + 5) - 1)
        return n is not None and n > stim._tick(b + 4)

    def to_start_fits(stim, b):
        # LONG_TO_START: the pulse under 2P, the run before it long by the
        # clock before tick B + 2: armed on tick B + 2
        n = long_from(stim, stim._tick(b - 1) + 1, stim._tick(b + 2) - 1)
        return span_under_two_periods(stim, b + 4, period) and n is not None and \
            n > stim._tick(b + 1)

    for repeat in range(2):
        for adopts, gap in defer_categories(period):
            what = "high pulse from the clock after start sample 2 through sample 4 (the flip " \
                   "five ticks late, lead 3)"
            label = defer_label(grid, what, adopts, gap) + f" #{repeat}"
            if defer_place(stim, lambda a: gap_at(stim, a + 7) == gap and five_late_fits(a),
                           label, results.unreachable):
                index, edge, first = defer_filter_frame(stim, rng.getrandbits(8),
                                                        FLIP_FIVE_LATE_PULSE, on_tick=True)
                cases.append(DeferCase("five late", label, index, edge, first + 7, adopts,
                                       requal=first + 8, placed=(first, 2, 5)))
            for fails in (False, True):
                what = f"long start with base 5 (lead 3), its re-qualification " \
                       f"{'high' if fails else 'low'}"
                label = defer_label(grid, what, adopts, gap) + f" #{repeat}"
                if OS == 16 and not fails:
                    # at 16x the filter passes only the last low run of this
                    # start bit, which places no frame as sent
                    results.unreachable.append(label)
                    continue
                stop = (AHEAD_SHORT, AHEAD_ON_S)[repeat]
                if not defer_place(stim, ahead_fits(stim, period, stop,
                                                    lambda stim, b: gap_at(stim, b + 5) == gap
                                                    and long_fits(stim, b)),
                                   label, results.unreachable):
                    continue
                *ahead, index, edge, own, first = frame_then_long(
                    stim, stop, REQUAL_LONG_FAIL if fails else REQUAL_LONG_PASS,
                    None if fails else rng.getrandbits(8))
                runs = low_runs(stim, own, stim.ticks[first + 6])
                assert OS == 16 or arming_tick(stim, runs) == first + 5, f"{label}: armed"
                cases += [ahead_case(label, ahead),
                          DeferCase("base 5 " + ("high" if fails else "low"), label, index,
                                    edge, first + 5, adopts, requal=first + 6, fails=fails,
                                    placed=None if fails else (first, 0, 5))]
            for fails in (False, True):
                what = f"a start right after a false start (lead 3), its re-qualification " \
                       f"left to the next clock sample, {'high' if fails else 'low'}"
                label = defer_label(grid, what, adopts, gap) + f" #{repeat}"
                if OS == 16 and not fails:
                    # at 16x the filter's flip on A + 6 places no frame as sent
                    results.unreachable.append(label)
                    continue
                if not defer_place(stim, lambda a: gap_at(stim, a + 8) == gap, label,
                                   results.unreachable):
                    continue
                index, edge, first = long_shape(stim, period, REQUAL_LATE_FAIL if fails
                                                else REQUAL_LATE_PASS,
                                                None if fails else rng.getrandbits(8))
                cases.append(DeferCase("late " + ("high" if fails else "low"), label, index,
                                       edge, first + 8, adopts, requal=first + 9, fails=fails,
                                       late=True))
        for kind in REQUAL_ALT_KINDS:
            what = {"alt B in HUNT": "passed on the next edge B",
                    "alt A in HUNT": "turned to the start edge A"}[kind]
            label = f"{grid}: long start with its start edge in reserve, {what} by the " \
                    f"re-qualification in HUNT, adopt_i from W through its tick #{repeat}"
            if OS == 16 or not three_sample_pulses_fit(period):
                results.unreachable.append(label)
                continue
            if kind == "alt B in HUNT":
                if not defer_place(stim, ahead_fits(stim, period, AHEAD_FIVE,
                                                    to_start_fits), label, results.unreachable):
                    continue
                *ahead, index, edge, own, first = frame_then_long(
                    stim, AHEAD_FIVE, LONG_TO_START, rng.getrandbits(8) | 1)
                arm, requal, placed = first + 2, first + 6, (first, 0, 2)
                cases.append(ahead_case(label, ahead))
            else:
                if not defer_place(stim, lambda a: after_pulse_fits(period)(stim, a), label,
                                   results.unreachable):
                    continue
                index, edge, first = long_shape(stim, period, LONG_AFTER_PULSE,
                                                rng.getrandbits(8) | 1, "tick")
                own, arm, requal, placed = edge, first + 7, first + 11, (first, 0, 7)
            runs = low_runs(stim, own, stim.ticks[first + OS - 1])
            assert arming_tick(stim, runs) == arm, f"{label}: armed"
            # adopt_i from W through the cycle of the re-qualification tick
            adopts = stim.ticks[requal] - stim.ticks[arm]
            cases.append(DeferCase(kind, label, index, edge, arm, adopts, requal=requal,
                                   placed=placed, reserve=kind[4]))
    stim.idle(2 * OS)
    await results.run(dut, stim, cases, grid, f"{seed}-{grid}")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def deferred_requal_in_hunt(dut):
    """cp_rx_defer_tick (a re-qualification in HUNT, passed and failed),
    cp_rx_long_alt (in HUNT) and cp_rx_start_firm (a deferred
    re-qualification), spec 2.3 and 4.3 (HUNT, "Deferred start", "Which
    edge Y is"): at tick periods of 2.0, 2.1, 2.5 and 3.1 clocks, starts
    placed with a lead of 3, whose re-qualification comes on the first tick
    after W, with adopt_i in W and in the next cycle, on the tick grid
    phases that put that tick in the second adoption cycle (the
    re-qualification is taken there, adopt_i changes nothing), in the start
    cycle after one or two adoption cycles, or after the deferral: the
    filter's flip five ticks late (FLIP_FIVE_LATE_PULSE: est 5, the samples
    two ticks after A; where the low run before the pulse is not long),
    re-qualified low; a long start with base 5 behind a stop pulse
    (REQUAL_LONG_PASS, REQUAL_LONG_FAIL) re-qualified low (straight to DATA)
    or high (a false start, no frame); a start on a line still low right
    after a false start (REQUAL_LATE), its re-qualification a vote left to
    the next clock sample, settled low (straight to DATA) or high (a false
    start in the next cycle); twice each. And, at 8x where three tick
    samples lie under 2P, the two long starts that keep the start edge in
    reserve (REQUAL_ALT_KINDS) with adopt_i from W through their
    re-qualification tick, four ticks on: passed on the next edge, and read
    1 and turned to DATA placed for the start edge, both in HUNT. Inside
    the deferral the re-qualification cycle is no idle point (idle_o 0
    there, whatever it reads); straight to DATA from it, or HUNT after it
    (after the next cycle for a vote left to it) on a false start. On the
    line without adoptions, from the inputs: the start in the cycle after
    its flip's, arming or false start's tick, placed where spec 4.3 places
    it (but for a start right after a false start), or the false start; for
    REQUAL_LATE the votes meant. With them: each frame as sent, its data,
    flags, timestamp, gap flag, hit and stop strobe cycle those of the line
    without them (the DUT's own run, checked against the bytes sent too), no
    frame from a false start. Both runs against the model in every cycle,
    model mismatches reported apart. At 16x the five-late frames and the
    shapes re-qualified high (nothing starts there), adopt_i from the
    model's start cycle, as sent and as without the adoptions (data, flags,
    timestamp)."""
    rng = random.Random("uart-rx-deferred-requal-in-hunt")
    await start(dut)
    results = DeferResults("deferred re-qualification in HUNT")
    for grid, acc_w, baud_inc in DEFER_GRIDS:
        await deferred_requal_cases(dut, results, grid, acc_w, baud_inc, rng,
                                    "deferred-requal-in-hunt")
    results.finish(dut, [(kind, adopts, how, where) for kind, how in (
        ("five late", "DATA"), ("base 5 low", "DATA"), ("base 5 high", "false"),
        ("late low", "DATA"), ("late high", "late false"))
        for adopts, where in DEFER_REQUAL_PLACES],
        [(kind, "DATA") for kind in REQUAL_ALT_KINDS])
    if OS == 8:
        dut._log.info("cover: cp_rx_defer_tick (a re-qualification in HUNT), cp_rx_long_alt (in "
                      "HUNT), cp_rx_start_firm (a deferred re-qualification)")
