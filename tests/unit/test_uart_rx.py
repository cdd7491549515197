"""Unit test of ot_uart_rx against the receiver model (spec 4.3 to 4.5): tick_i,
line_i, sync_i, ts_i, ts_clear_i, cfg_i, hit_i, capture_i, adopt_i and
frame_ready_i driven per cycle, every output (idle_o and inflight_o
included) compared with the model in every cycle. Each test's docstring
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
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.ot_types import ChCfg, Frame, PAR_EVEN, PAR_NONE, PAR_ODD, TS_SYNC_LATENCY, TS_W
from model.rx_model import (BREAK_WAIT, HUNT, IDLE_STATES, LINE_WAIT, START, FrameRegister,
                            Levels, UartRxModel, glitch_filter_run, inflight_cycles,
                            ts_clear_window)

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


class Stimulus:
    """Builds sync_i bit by bit in units of ticks; each level change lands at a
    random cycle after the previous tick, so every bit holds an exact number
    of tick samples. line_i is the glitch filter's answer to sync_i."""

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
        line = glitch_filter_run(self.ticks, self.sync)
        hits = [rng_hit.getrandbits(1) for _ in range(end + 1)]
        for _ in range(20):
            model = UartRxModel(OS)
            frames = model.run(self.ticks, line, self.sync, self.cfg_schedule, end,
                               ts_of=ts_of, hit_at=lambda c: hits[c], ts_clear_cycles=clears,
                               adopt_cycles=self.adopts, capture_at=self.capture)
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
        return Expected(self, model, frames, line, hits, end, rng_hit, clears, force_ready)


class Expected:
    """Per-cycle inputs and model outputs of one stimulus."""

    def __init__(self, stim, model, frames, line, hits, end, rng, clears=(), force_ready=None):
        self.end = end
        self.frames = frames
        self.dropped = model.dropped
        self.false_starts = model.false_starts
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
        self.idle = [int(model.engine.state_at(c) in IDLE_STATES) for c in range(end)]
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


async def drive(dut, exp, label, stop_at=None):
    """Drive each cycle's inputs right after its rising edge, then compare every
    output with the model once the cycle has settled."""
    end = exp.end if stop_at is None else stop_at
    prev = {}
    counts = {"frames": 0}

    def put(name, value):
        if prev.get(name) != value:
            getattr(dut, name).value = value
            prev[name] = value

    for cycle in range(end):
        await RisingEdge(dut.clk_i)
        put("tick_i", exp.tick[cycle])
        put("line_i", exp.line[cycle])
        put("sync_i", exp.sync[cycle])
        put("hit_i", exp.hit[cycle])
        put("adopt_i", exp.adopt[cycle])
        put("capture_i", exp.capture[cycle])
        put("frame_ready_i", exp.ready[cycle])
        put("ts_clear_i", exp.clear[cycle])
        dut.ts_i.value = ts_of(cycle)
        if cycle in exp.cfg_at:
            put("cfg_i", exp.cfg_at[cycle])
        await ReadOnly()
        where = f"{label}: cycle {cycle}"
        idle = read_int(dut.idle_o)
        assert idle == exp.idle[cycle], f"{where}: idle_o {idle}, model {exp.idle[cycle]}"
        inflight = read_int(dut.inflight_o)
        assert inflight == exp.inflight[cycle], \
            f"{where}: inflight_o {inflight}, model {exp.inflight[cycle]}"
        strobe = read_int(dut.strobe_o)
        frame = exp.strobe.get(cycle)
        assert strobe == int(frame is not None), f"{where}: strobe_o {strobe}, model {1 - strobe}"
        if frame is not None:
            got = (read_int(dut.par_err_o), read_int(dut.framing_o), read_int(dut.brk_o))
            want = (frame.parity_err, frame.stop1_err, frame.brk)
            assert got == want, f"{where}: strobe par/framing/brk {got}, model {want}"
        done = read_int(dut.done_o)
        frame = exp.done.get(cycle)
        assert done == int(frame is not None), f"{where}: done_o {done}, model {1 - done}"
        if frame is not None:
            good = read_int(dut.done_good_o)
            assert good == frame.good, f"{where}: done_good_o {good}, model {frame.good}"
        data_done = read_int(dut.data_done_o)
        frame = exp.data_done.get(cycle)
        assert data_done == int(frame is not None), \
            f"{where}: data_done_o {data_done}, model {1 - data_done}"
        if frame is not None:
            data = read_int(dut.data_o)
            assert data == frame.data, f"{where}: data_o {data:#x}, model {frame.data:#x}"
        valid = read_int(dut.frame_valid_o)
        assert valid == exp.valid[cycle], f"{where}: frame_valid_o {valid}, model {exp.valid[cycle]}"
        if valid:
            got = Frame.unpack(read_int(dut.frame_o))
            want = frame_of(exp.shown[cycle])
            assert got == want, f"{where}: frame_o {got}, model {want}"
            if exp.ready[cycle]:
                counts["frames"] += 1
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
    stim.hold(0, first_low)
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
    whole. Every output against the model in every cycle, the records also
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
