"""Channel receive test on tb_ot_channel: UartSource plus a glitch injector on
rx_i, each change fed with its sampling cycle to the channel model, which must
agree on every frame field, count, adoption and hit; T2 and T3 measured against
the bytes sent. Each test's docstring names its cover points.
"""
BUILD = {
    "toplevel": "tb_ot_channel",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/common/ot_sync_2ff.sv", "rtl/uart/ot_tick_gen.sv", "rtl/uart/ot_low_run.sv",
                "rtl/uart/ot_glitch_filter.sv", "rtl/uart/ot_uart_rx.sv", "rtl/uart/ot_trig_match.sv",
                "rtl/uart/ot_channel.sv", "tests/unit/tb_ot_channel.sv"],
    "variants": [
        {"name": "os16", "parameters": {"OVERSAMPLE": 16}},
        {"name": "os8", "parameters": {"OVERSAMPLE": 8}},
        {"name": "t2_minus2", "parameters": {"OVERSAMPLE": 16}},
        {"name": "t2_plus2", "parameters": {"OVERSAMPLE": 16}},
        {"name": "t3_os8", "parameters": {"OVERSAMPLE": 8}},
        {"name": "t2_os8_minus", "parameters": {"OVERSAMPLE": 8}},
        {"name": "t2_os8_plus", "parameters": {"OVERSAMPLE": 8}},
        {"name": "t3_sweep_os16", "parameters": {"OVERSAMPLE": 16, "ACC_W": 24}},
        {"name": "t3_sweep_os8_a", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_sweep_os8_b", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_sweep_os8_c", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_sweep_os8_d", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_os8_a", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_os8_b", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_os8_c", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_os8_d", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_os8_e", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_runs_os8_a", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_runs_os8_b", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_start_runs_os8_c", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_stop_set_os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_seven_os8_a", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_seven_os8_b", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_seven_os8_c", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_seven_stop_os8_a", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_seven_stop_os8_b", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
        {"name": "t3_idle_os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}},
    ],
    "timeout_s": 1500,
}

import ast
import bisect
import logging
import math
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.uart import UartSource

from model.ot_types import ChCfg, Frame, PAR_EVEN, PAR_NONE, PAR_ODD, baud_inc_for
from model.rx_model import START, STATE_NAMES, PhaseAccumulator, RxModel

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
VARIANT = os.environ.get("OT_TEST_VARIANT", "os16")
OS = PARAMS.get("OVERSAMPLE", 16)
ACC_W_PARAM = PARAMS.get("ACC_W", 24)
PERIOD_PS = 20_000
RESET_CYCLES = 4
BAUD = 115_200
BAUD_INC = baud_inc_for(BAUD, OS)           # 618,475 at 16x
TICK_CYCLES = (1 << 24) / BAUD_INC          # 27.127 at 16x, 54.25 at 8x
NOMINAL_BIT_PS = 1e12 / BAUD
ADOPT_WATCHDOG = 200_000                    # cycles; a frame ends well before


def only(*variants, **kwargs):
    """Register the test in the named variants only, so that the two T2 runs
    are variants of their own and run in parallel."""
    def wrap(function):
        return cocotb.test(**kwargs)(function) if VARIANT in variants else function
    return wrap


def now_ps():
    return round(get_sim_time("ps"))


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def bit_ns_for(offset):
    """The sender's bit time in whole ns (UartSource's resolution), rounded away
    from nominal so that the real offset is at least the one asked for."""
    exact = NOMINAL_BIT_PS / 1000 / (1 + offset)
    return math.ceil(exact) if offset < 0 else math.floor(exact) if offset > 0 else round(exact)


def on_ns_grid(time_ps):
    """Whole nanoseconds: every change then stays half a ns off the clock edges."""
    return int(time_ps) // 1000 * 1000


def parity_of(data, parity):
    ones = bin(data).count("1")
    return ones % 2 if parity == PAR_EVEN else 1 - ones % 2


class LineDriver:
    """Stands in for rx_i towards UartSource: XORs the glitch injector's pulses
    onto the sender's level and records every change of rx_i."""

    def __init__(self, signal):
        self.signal = signal
        self._path = signal._path
        self.sender_level = 1
        self.inverted = 0
        self.level = 1
        self.events = []          # (time in ps, new level)
        signal.value = 1

    def setimmediatevalue(self, value):
        self._set(value)

    @property
    def value(self):
        return self.sender_level

    @value.setter
    def value(self, value):
        self._set(value)

    def _set(self, value):
        self.sender_level = int(value)
        self._update()

    def _update(self):
        level = self.sender_level ^ self.inverted
        if level != self.level:
            self.level = level
            self.signal.value = level
            self.events.append((now_ps(), level))

    async def pulse(self, width_ps):
        """Invert the line for width_ps."""
        self.inverted ^= 1
        self._update()
        await Timer(width_ps, unit="ps")
        self.inverted ^= 1
        self._update()


class ChannelBench:
    """Reset, configuration through pend_cfg_i/pend_i, frame and hit capture,
    and the comparison with the model, one segment per reset release."""

    def __init__(self, dut):
        self.dut = dut
        self.line = LineDriver(dut.rx_i)
        self.tasks = []
        self.rng = random.Random(f"channel-rx-bench-{VARIANT}")
        self.sources = {}

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.pend_cfg_i.value = 0
        dut.pend_i.value = 0
        dut.ts_clear_i.value = 0    # no arm here: every frame is kept
        dut.capture_i.value = 0     # no capture: no frame has capt, nothing in flight
        dut.fire_i.value = 1        # every hit fires
        dut.frame_ready_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        await self.release()

    async def release(self):
        """Reset for RESET_CYCLES edges, released at a falling edge; the next
        rising edge is edge 0 of a new segment."""
        dut = self.dut
        for task in self.tasks:
            task.cancel()
        dut.rst_ni.value = 0
        dut.pend_i.value = 0
        dut.ts_clear_i.value = 0
        dut.frame_ready_i.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        assert read_int(dut.frame_valid_o) == 0, "frame_valid_o high in reset"
        dut.rst_ni.value = 1
        self.edge0_ps = now_ps() + PERIOD_PS // 2
        self.first_event = len(self.line.events)
        self.start_level = self.line.level
        self.model = RxModel(OS, ACC_W_PARAM)
        self.frames, self.hits, self.adopts = [], [], []
        self.tasks = [cocotb.start_soon(self._watch_frames()),
                      cocotb.start_soon(self._watch_hits())]

    def cycle_now(self):
        return (now_ps() - self.edge0_ps) // PERIOD_PS

    def cycle_of(self, time_ps):
        """The cycle whose starting edge first samples a change made at time_ps."""
        offset = time_ps - self.edge0_ps
        assert offset % PERIOD_PS != 0, f"rx_i changed on a clock edge ({offset} ps)"
        return max(0, -(-offset // PERIOD_PS))

    async def apply(self, cfg):
        """pend_cfg_i/pend_i as ot_cfg_shadow drives them: high until adopt_o."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        pend_cycle = self.cycle_now()
        dut.pend_cfg_i.value = cfg.pack()
        dut.pend_i.value = 1
        self.model.set_cfg(pend_cycle, cfg)
        for _ in range(ADOPT_WATCHDOG):
            await ReadOnly()
            if read_int(dut.adopt_o):
                self.adopts.append(self.cycle_now())
                await RisingEdge(dut.clk_i)
                dut.pend_i.value = 0
                return
            await RisingEdge(dut.clk_i)
        raise AssertionError(f"no adopt_o within {ADOPT_WATCHDOG} cycles")

    async def _watch_frames(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.frame_valid_o)
            await ReadOnly()
            cycle = self.cycle_now()
            frame = Frame.unpack(read_int(dut.frame_o))
            self.frames.append((cycle, frame))
            await RisingEdge(dut.clk_i)
            # The packer's grant comes within N_CH cycles (spec 6.2).
            for _ in range(self.rng.randint(0, 3)):
                await RisingEdge(dut.clk_i)
            dut.frame_ready_i.value = 1
            await ReadOnly()
            assert read_int(dut.frame_valid_o) == 1, f"frame from cycle {cycle} not held"
            held = Frame.unpack(read_int(dut.frame_o))
            assert held == frame, f"frame from cycle {cycle} changed while waiting: {held}"
            await RisingEdge(dut.clk_i)
            dut.frame_ready_i.value = 0

    async def _watch_hits(self):
        while True:
            await RisingEdge(self.dut.hit_o)
            self.hits.append(self.cycle_now())

    def transitions(self):
        out = [(0, self.start_level)]
        for time_ps, level in self.line.events[self.first_event:]:
            out.append((self.cycle_of(time_ps), level))
        return out

    def check(self, label, end_cycle=None):
        """Model against the design for this segment up to end_cycle (default:
        now). Returns the model's frames."""
        end = self.cycle_now() if end_cycle is None else end_cycle
        model = RxModel(OS, ACC_W_PARAM)
        model.pending = list(self.model.pending)
        expected = model.run(self.transitions(), end, ts_of=lambda c: c + 1)
        seen = [(cycle, frame) for cycle, frame in self.frames if cycle <= end]
        assert model.adopt_cycles == self.adopts, \
            f"{label}: adoption in cycles {self.adopts}, model {model.adopt_cycles}"
        for index, (want, (cycle, got)) in enumerate(zip(expected, seen)):
            want_frame = Frame(ts=want.ts, data=want.data, parity_err=want.parity_err,
                               framing_err=want.framing_err, brk=want.brk,
                               trigger=want.trigger, gap=want.gap, capt=want.capt)
            assert cycle == want.done_cycle + 1 and got == want_frame, (
                f"{label}: frame {index}: valid from cycle {cycle} {got}; model: "
                f"valid from {want.done_cycle + 1} {want_frame} (start {want.start_cycle}, "
                f"strobe {want.strobe_cycle})")
        assert len(seen) == len(expected), (
            f"{label}: {len(seen)} frames, model {len(expected)}; first extra: "
            f"{(seen + [None])[len(expected)] if len(seen) > len(expected) else expected[len(seen)]}")
        want_hits = [f.strobe_cycle for f in expected if f.trigger]
        seen_hits = [cycle for cycle in self.hits if cycle < end]
        # A frame cut by a reset after its strobe has a hit but no record.
        assert seen_hits[:len(want_hits)] == want_hits and len(seen_hits) - len(want_hits) <= 1, \
            f"{label}: hit_o in cycles {seen_hits[:8]}, model {want_hits[:8]}"
        self.model_frames = expected
        self.model_false_starts = model.false_starts
        self.model_starts = model.starts
        self.model_stop_high_line_low = model.stop_high_line_low
        self.model_set_cycles = model.set_cycles
        self.model_long_starts = model.long_starts
        self.model_long_alts = model.long_alts
        return expected

    def source(self, bits, stop_bits, bit_ns):
        """A UartSource per format; a parity bit is sent as one more data bit
        (cocotbext-uart has no parity setting)."""
        key = (bits, stop_bits, bit_ns)
        if key not in self.sources:
            source = UartSource(self.line, baud=1e9 / (bit_ns + 0.25), bits=bits,
                                stop_bits=stop_bits)
            logging.getLogger(f"cocotb.{self.line._path}").setLevel(logging.WARNING)
            self.sources[key] = source
        return self.sources[key]

    async def off_edge(self):
        """A moment half a nanosecond off the ns grid, so that the sender's
        changes (whole ns apart) never coincide with a clock edge."""
        await RisingEdge(self.dut.clk_i)
        await Timer(self.rng.randint(1, 18) * 1000 + 500, unit="ps")

    async def idle_ns(self, length_ns):
        await Timer(max(int(length_ns), 1), unit="ns")


def word_for(data, cfg, stop1_low=False):
    """The UartSource word and bit count for one frame under cfg."""
    word, bits = data, cfg.data_bits
    if cfg.parity != PAR_NONE:
        word |= parity_of(data, cfg.parity) << bits
        bits += 1
    if stop1_low:
        bits += 1               # a 0 in the first stop position, then the real stop
    return word, bits


def cfg_for(**fields):
    base = dict(enable=1, baud_inc=BAUD_INC, data_bits=8, parity=PAR_NONE, two_stop=0)
    base.update(fields)
    return ChCfg(**base)


async def send(bench, cfg, data_list, bit_ns, gap_bits=0, glitch=None):
    """Frames under cfg, back to back when gap_bits is 0; glitch(index,
    start_ps) may return (offset_ps, width_ps) for an inverting pulse."""
    source = bench.source(cfg.data_bits + (cfg.parity != PAR_NONE), 1 + cfg.two_stop, bit_ns)
    await bench.off_edge()
    for index, data in enumerate(data_list):
        word, _ = word_for(data, cfg)
        start_ps = now_ps()
        source.write_nowait([word])
        pulse = glitch(index, start_ps) if glitch else None
        if pulse:
            offset_ps, width_ps = pulse
            await Timer(offset_ps, unit="ps")
            await bench.line.pulse(width_ps)
        frame_ps = (1 + cfg.data_bits + (cfg.parity != PAR_NONE) + 1 + cfg.two_stop) * bit_ns * 1000
        remaining = start_ps + frame_ps + gap_bits * bit_ns * 1000 - now_ps()
        if remaining > 0:
            await Timer(remaining, unit="ps")
    await source.wait()


def byte_errors(frames, sent):
    """Frames that differ from the bytes sent (data or any error flag), plus
    missing or extra frames."""
    errors = abs(len(frames) - len(sent))
    for (_, frame), data in zip(frames, sent):
        errors += int(frame.data != data or frame.parity_err or frame.framing_err or frame.brk)
    return errors


# ----------------------------------------------------------------- targets
async def t2_run(dut, offset, cover):
    """2,000 random 8N2 frames from a sender off by ``offset``, in groups of
    back-to-back frames with random idle times between groups."""
    rng = random.Random(f"channel-rx-t2-{offset:+.2f}")
    bench = ChannelBench(dut)
    await bench.start()
    await bench.apply(cfg_for(data_bits=8, two_stop=1))
    bit_ns = bit_ns_for(offset)
    real_offset = NOMINAL_BIT_PS / 1000 / bit_ns - 1
    source = bench.source(8, 2, bit_ns)
    sent = []
    while len(sent) < 2000:
        group = [rng.getrandbits(8) for _ in range(min(rng.randint(1, 40), 2000 - len(sent)))]
        sent += group
        await bench.off_edge()
        source.write_nowait(group)
        await source.wait()
        await bench.idle_ns(rng.choice([0, 0, 1, 100, 2000, 3 * bit_ns, 11 * bit_ns]))
    await bench.idle_ns(3 * bit_ns)
    errors = byte_errors(bench.frames, sent)
    dut._log.info("T2 %+.3f%%: %d byte errors in 2000 frames", 100 * real_offset, errors)
    bench.check(f"T2 {offset:+.2f}")
    assert errors == 0, f"T2 {100 * real_offset:+.3f}%: {errors} byte errors"
    assert abs(real_offset) >= abs(offset)
    dut._log.info("cover: %s", cover)


@only("t2_minus2", timeout_time=400, timeout_unit="ms")
async def t2_sender_minus_2_percent(dut):
    """cp_rx_rate_minus2 (T2): 2,000 random 8N2 frames, sender 2% slow, zero
    byte errors, every frame as the model."""
    await t2_run(dut, -0.02, "cp_rx_rate_minus2")


@only("t2_plus2", timeout_time=400, timeout_unit="ms")
async def t2_sender_plus_2_percent(dut):
    """cp_rx_rate_plus2 (T2): 2,000 random 8N2 frames, sender 2% fast, zero
    byte errors, every frame as the model."""
    await t2_run(dut, +0.02, "cp_rx_rate_plus2")


@only("os16", "os8", timeout_time=200, timeout_unit="ms")
async def glitches_under_and_over_the_limit(dut):
    """T3 and cp_rx_glitch_start_under / _over: pulses shorter than two ticks
    on an idle line, inside the start bit and inside data bits never start a
    frame or change a bit (checked against the bytes sent); pulses of about
    three ticks and more do start a frame, which re-qualification drops
    (cp_rx_false_start)."""
    rng = random.Random(f"channel-rx-glitches-os{OS}")
    bench = ChannelBench(dut)
    await bench.start()
    cfg = cfg_for(data_bits=8, two_stop=0, baud_inc=BAUD_INC)
    await bench.apply(cfg)
    bit_ns = bit_ns_for(0)
    bit_ps = bit_ns * 1000
    tick_ps = TICK_CYCLES * PERIOD_PS
    under_max = math.ceil(2 * TICK_CYCLES)    # clock samples of a pulse shorter than 2P
    # Idle line: low pulses under the limit, each followed by 4 tick periods.
    await bench.off_edge()
    idle_pulses = 0
    for _ in range(120):
        width = rng.randint(1, under_max)
        await bench.line.pulse(width * PERIOD_PS)
        await Timer(on_ns_grid(4 * tick_ps) + rng.randint(0, 40) * PERIOD_PS, unit="ps")
        idle_pulses += 1
    await Timer(on_ns_grid(4 * tick_ps), unit="ps")
    bench.check("idle pulses under the limit")
    assert bench.frames == [], f"a pulse under two ticks started a frame: {bench.frames[0]}"
    assert bench.model_false_starts == [], "model: a pulse under two ticks started a frame"
    dut._log.info("T3 idle line: %d pulses of 1..%d cycles, no frame started", idle_pulses,
                  under_max)
    # Frames with one pulse under the limit each, anywhere inside the start bit
    # or a data bit (one clock clear of the bit's edges).
    sent, placed = [], []

    def under_glitch(index, start_ps):
        position = placed[index][0]
        width = rng.randint(1, under_max) * PERIOD_PS
        into_bit = on_ns_grid(rng.randint(PERIOD_PS, bit_ps - width - PERIOD_PS))
        placed[index] = (position, width, into_bit)
        return position * bit_ps + into_bit, width

    for _ in range(240):
        sent.append(rng.getrandbits(8))
        placed.append((rng.choice([0, 0, 0] + list(range(1, 9))), 0, 0))
    await send(bench, cfg, sent, bit_ns, gap_bits=1, glitch=under_glitch)
    await Timer(bit_ps * 2, unit="ps")
    bench.check("pulses under the limit inside frames")
    assert len(bench.frames) == len(sent), f"{len(bench.frames)} frames for {len(sent)} sent"
    # Pulses that start within three ticks after a bit's leading edge move
    # the filter's flip most (spec 4.2); at 8x the samples are voted from the
    # synchronized line for that reason (spec 4.3). Counted apart, both held
    # to zero.
    near_edge_ticks = 3
    misses = {"near": 0, "inside": 0}
    placements = {"near": 0, "inside": 0}
    for (cycle, frame), data, (position, width, into_bit) in zip(bench.frames, sent, placed):
        where = "near" if into_bit < near_edge_ticks * tick_ps else "inside"
        placements[where] += 1
        if frame.data != data or frame.parity_err or frame.framing_err or frame.brk:
            misses[where] += 1
            dut._log.warning("T3 miss: sent %#04x got %s; pulse in bit %d (0: start), %.2f "
                             "ticks into it, %.2f ticks wide", data, frame, position,
                             into_bit / tick_ps, width / tick_ps)
    in_start = sum(1 for position, _, _ in placed if position == 0)
    dut._log.info("T3 %dx in frames: %d pulses under two ticks (%d in the start bit, %d in data "
                  "bits): %d frames changed", OS, len(placed), in_start, len(placed) - in_start,
                  misses["near"] + misses["inside"])
    dut._log.info("T3 %dx: pulses starting within 3 ticks after a bit edge: %d of %d frames "
                  "changed; later in the bit: %d of %d", OS, misses["near"], placements["near"],
                  misses["inside"], placements["inside"])
    assert misses["inside"] == 0, f"T3: {misses['inside']} frames changed by pulses under two ticks"
    assert misses["near"] == 0, (f"T3: {misses['near']} frames changed by pulses under two ticks "
                                 f"within three ticks after a bit edge")
    dut._log.info("cover: cp_rx_glitch_start_under")
    # Over the limit: high pulses of 3 to 3.5 ticks across the re-qualification
    # point of the start bit, then low pulses of the same length on the line.
    before = len(bench.frames)
    over = []

    def over_glitch(index, start_ps):
        # From 3.1 ticks (84 cycles at 16x) a pulse always holds three samples.
        width = int(rng.uniform(3.1, 3.5) * tick_ps) // PERIOD_PS * PERIOD_PS
        offset = on_ns_grid(bit_ps / 2 - width / 2) + rng.randint(-2, 2) * PERIOD_PS
        over.append(width)
        return offset, width

    await send(bench, cfg, [rng.getrandbits(8) for _ in range(12)], bit_ns, gap_bits=3,
               glitch=over_glitch)
    await bench.off_edge()
    for _ in range(12):
        await bench.line.pulse(int(rng.uniform(3.1, 3.5) * tick_ps) // PERIOD_PS * PERIOD_PS)
        await Timer(on_ns_grid(20 * tick_ps), unit="ps")
    await Timer(bit_ps * 2, unit="ps")
    bench.check("pulses over the limit")
    false_starts = len(bench.model_false_starts)
    dut._log.info("over the limit: %d frames for 12 frames with a start-bit pulse and 12 idle "
                  "pulses; %d false starts", len(bench.frames) - before, false_starts)
    # At 8x re-qualification is only four ticks after the filtered edge, so a
    # pulse of 3.1 to 3.5 ticks may pass it: only the model decides there.
    if OS == 16:
        assert false_starts >= 12, "pulses over the limit did not reach re-qualification"
    dut._log.info("cover: cp_rx_glitch_start_over")
    dut._log.info("cover: cp_rx_false_start")


@only("os16", timeout_time=100, timeout_unit="ms")
async def back_to_back_plus_2_percent(dut):
    """cp_rx_b2b_plus2: back-to-back frames with one stop bit from a sender 2%
    fast, 8N1, 7E1 and 9O1, against the bytes sent and the model."""
    rng = random.Random("channel-rx-b2b-plus2")
    bench = ChannelBench(dut)
    await bench.start()
    bit_ns = bit_ns_for(+0.02)
    total_errors = 0
    for bits, parity in ((8, PAR_NONE), (7, PAR_EVEN), (9, PAR_ODD)):
        cfg = cfg_for(data_bits=bits, parity=parity, two_stop=0)
        await bench.apply(cfg)
        first = len(bench.frames)
        sent = [rng.getrandbits(bits) for _ in range(150)]
        await send(bench, cfg, sent, bit_ns)
        await Timer(3 * bit_ns, unit="ns")
        errors = byte_errors(bench.frames[first:], sent)
        total_errors += errors
        dut._log.info("back to back +2%%, %d bits parity %d: %d byte errors in %d frames",
                      bits, parity, errors, len(sent))
    bench.check("back to back +2%")
    assert total_errors == 0
    dut._log.info("cover: cp_rx_b2b_plus2")


@only("os16", "os8", timeout_time=200, timeout_unit="ms")
async def formats_errors_and_breaks(dut):
    """cp_rx_parity_err, cp_rx_framing_err, cp_rx_break at channel level:
    formats 5..9 bits with parity and stop settings; parity errors, framing
    errors on the first and second stop bit (low for the whole bit, the next
    case right after it), a break and a long break, with the error triggers
    on (hit_o and frame.trigger against the model). The records must be
    exactly the frames sent, in order, each with its one injected error."""
    rng = random.Random(f"channel-rx-formats-os{OS}")
    bench = ChannelBench(dut)
    await bench.start()
    bit_ns = bit_ns_for(0)
    counts = {"parity": 0, "stop1": 0, "stop2": 0, "break": 0}
    sent_all = []           # (data, parity_err, framing_err, brk) per frame sent
    for bits, parity, two_stop in ((5, PAR_NONE, 1), (6, PAR_ODD, 0), (7, PAR_EVEN, 1),
                                   (8, PAR_EVEN, 0), (9, PAR_ODD, 1), (9, PAR_NONE, 0)):
        cfg = cfg_for(data_bits=bits, parity=parity, two_stop=two_stop, trig_parity_en=1,
                      trig_framing_en=1, trig_break_en=1, idle_gap=2)
        await bench.apply(cfg)
        sent = [rng.getrandbits(bits) | 1 for _ in range(6)]
        await send(bench, cfg, sent, bit_ns, gap_bits=rng.choice([0, 1, 3]))
        sent_all += [(data, 0, 0, 0) for data in sent]
        width = bits + (parity != PAR_NONE)
        await bench.off_edge()
        if parity != PAR_NONE:
            # Wrong parity: the data word with its parity bit inverted.
            source = bench.source(width, 1 + two_stop, bit_ns)
            for data in sent[:2]:
                word, _ = word_for(data, cfg)
                source.write_nowait([word ^ (1 << bits)])
                counts["parity"] += 1
                sent_all.append((data, 1, 0, 0))
            await source.wait()
        # First stop bit low: one more 0 bit before the sender's stop bits.
        source = bench.source(width + 1, 1 + two_stop, bit_ns)
        await bench.off_edge()
        word, _ = word_for(sent[0], cfg)
        source.write_nowait([word])
        counts["stop1"] += 1
        sent_all.append((sent[0], 0, 1, 0))
        await source.wait()
        # The stop bit was low for its whole bit time: the receiver waits in
        # LINE_WAIT for the sender's stop bit and takes the next case's start
        # edge (spec 4.3), so no idle time is left here.
        if two_stop:
            # Second stop bit low: a 1 then a 0 after the data, one stop bit.
            source = bench.source(width + 2, 1, bit_ns)
            await bench.off_edge()
            source.write_nowait([word | (1 << width)])
            counts["stop2"] += 1
            sent_all.append((sent[0], 0, 1, 0))
            await source.wait()
        # A break of one frame time and one of five, then idle.
        for frames_low in (1, 5):
            await bench.off_edge()
            bench.line.value = 0
            await Timer(frames_low * (width + 3) * bit_ns, unit="ns")
            bench.line.value = 1
            counts["break"] += 1
            sent_all.append((0, 0, 0, 1))
            await Timer(2 * bit_ns, unit="ns")
        await send(bench, cfg, sent[:2], bit_ns)
        sent_all += [(data, 0, 0, 0) for data in sent[:2]]
        await Timer(2 * bit_ns, unit="ns")
    frames = bench.check("formats and errors")
    got = [(f.data, f.parity_err, f.framing_err, f.brk) for _, f in bench.frames]
    assert len(got) == len(sent_all), f"{len(got)} records for {len(sent_all)} frames sent"
    for index, (have, want) in enumerate(zip(got, sent_all)):
        assert have == want, f"record {index}: (data, parity, framing, break) {have}, sent {want}"
    assert sum(f.brk for f in frames) == counts["break"], "one break record per break"
    assert bench.hits, "no hit_o with the error triggers on"
    dut._log.info("cover: cp_rx_parity_err (%d)", counts["parity"])
    dut._log.info("cover: cp_rx_framing_err (first stop %d, second stop %d)", counts["stop1"],
                  counts["stop2"])
    dut._log.info("cover: cp_rx_break (%d breaks, one record each)", counts["break"])


async def drive_levels(bench, levels, bit_ns):
    """One level per bit time on rx_i, by hand; returns the time of the first
    change (the start edge when the line was high before)."""
    first_ps = now_ps()
    for level in levels:
        bench.line.value = level
        await Timer(bit_ns, unit="ns")
    return first_ps


def frame_levels(cfg, data, last_stop_low=False):
    bits = [0] + [(data >> k) & 1 for k in range(cfg.data_bits)]
    if cfg.parity != PAR_NONE:
        bits.append(parity_of(data, cfg.parity))
    bits += [1] * (1 + cfg.two_stop)
    if last_stop_low:
        bits[-1] = 0
    return bits


# (bit times the bad last stop bit stays low beyond its own, high pulses under
# two ticks inside that stretch, ticks of high line before the good frame,
# apply a configuration while the receiver waits)
RESYNC_CASES = [
    (0, 0, OS, False),
    (0.5, 0, 4, False),
    (3, 0, 4, True),
    (1, 1, OS // 2, True),
    (2, 3, 4, False),
    (5, 2, 2 * OS, True),
]


@only("os16", "os8", timeout_time=200, timeout_unit="ms")
async def framing_resync(dut):
    """cp_rx_framing_resync at channel level: a frame whose single stop bit,
    or whose second stop bit, stays low for its whole bit time and longer is
    followed by a good frame. Against the bytes sent: exactly one record,
    with framing_err, for the bad frame, then the good frame with the
    timestamp of its own start edge on rx_i. High pulses shorter than two
    ticks inside the low stretch (the filter removes them) leave the receiver
    in LINE_WAIT: no record starts there. An apply made while it waits (a
    change of idle_gap) is adopted in the next cycle (LINE_WAIT is an idle
    point, spec 2.3) and the receiver still waits for the line to rise;
    everything, adoption cycles included, also against the model.
    Cover: cp_cfg_adopt_line_wait (channel)."""
    rng = random.Random(f"channel-rx-framing-resync-os{OS}")
    bench = ChannelBench(dut)
    await bench.start()
    bit_ns = bit_ns_for(0)
    bit_ps = bit_ns * 1000
    tick_ps = TICK_CYCLES * PERIOD_PS
    under_max = math.ceil(2 * TICK_CYCLES)    # clock samples of a pulse shorter than 2P
    settle_ps = on_ns_grid(4 * tick_ps)       # low after a pulse: the filter count back at 0
    expected = []                             # (data, parity, framing, break, start edge ps)
    deferred = 0
    pulses_sent = 0
    for bits, parity, two_stop in ((8, PAR_NONE, 0), (7, PAR_EVEN, 1), (9, PAR_ODD, 0),
                                   (6, PAR_NONE, 1)):
        cfg = cfg_for(data_bits=bits, parity=parity, two_stop=two_stop, trig_framing_en=1,
                      idle_gap=1)
        await bench.apply(cfg)
        for extra_bits, pulses, high_ticks, apply_while_low in RESYNC_CASES:
            # Each apply in LINE_WAIT changes the settings (idle_gap 1 <-> 2),
            # which leaves the frame format as it is.
            cfg = cfg_for(data_bits=bits, parity=parity, two_stop=two_stop, trig_framing_en=1,
                          idle_gap=3 - cfg.idle_gap) if apply_while_low else cfg
            # Nonzero data: a low first stop bit after zero data is a break.
            bad, good = rng.getrandbits(bits) | 1, rng.getrandbits(bits)
            await bench.off_edge()
            bad_edge = await drive_levels(bench, frame_levels(cfg, bad, True), bit_ns)
            applier = cocotb.start_soon(bench.apply(cfg)) if apply_while_low else None
            low_ps = 0
            for _ in range(pulses):
                await Timer(settle_ps, unit="ps")
                width_ps = rng.randint(1, under_max) * PERIOD_PS
                await bench.line.pulse(width_ps)
                low_ps += settle_ps + width_ps
                pulses_sent += 1
            rest_ps = max(on_ns_grid(extra_bits * bit_ps) - low_ps, settle_ps if pulses else 0)
            if rest_ps:
                await Timer(rest_ps, unit="ps")
            rise_cycle = bench.cycle_of(now_ps())
            bench.line.value = 1
            await Timer(on_ns_grid(high_ticks * tick_ps), unit="ps")
            if applier is not None:
                if not applier.done():
                    await applier
                    # apply() returns on a clock edge: back off the edges.
                    await bench.off_edge()
                adopt = bench.adopts[-1]
                # adopted in the first cycle of pend_i, long before rx_i rose
                applied_cycle = bench.model.pending[-1][0]
                assert adopt == applied_cycle and adopt < rise_cycle, (
                    f"apply in LINE_WAIT adopted in cycle {adopt}, pend_i from "
                    f"{applied_cycle}, rx_i rose in {rise_cycle}")
                deferred += 1
            good_edge = await drive_levels(bench, frame_levels(cfg, good), bit_ns)
            expected += [(bad, 0, 1, 0, bad_edge), (good, 0, 0, 0, good_edge)]
            await Timer(rng.choice([0, 1, 2]) * bit_ns + 1, unit="ns")
    await Timer(3 * bit_ns, unit="ns")
    bench.check("framing resync")
    assert len(bench.frames) == len(expected), \
        f"{len(bench.frames)} records for {len(expected)} frames sent"
    for index, ((cycle, got), (data, par, framing, brk, edge_ps)) in enumerate(
            zip(bench.frames, expected)):
        # The edge register loads ts (cycle + 1 in this harness) in the cycle
        # in which the synchronized line first reads 0: two edges after rx_i.
        want_ts = bench.cycle_of(edge_ps) + 2
        have = (got.data, got.parity_err, got.framing_err, got.brk, got.ts)
        assert have == (data, par, framing, brk, want_ts), (
            f"record {index} (valid from cycle {cycle}): (data, parity, framing, break, ts) "
            f"{have}, sent {(data, par, framing, brk, want_ts)}")
    assert deferred == 3 * 4, f"{deferred} applies in LINE_WAIT checked"
    dut._log.info("framing resync %dx: %d bad frames, %d filtered pulses in LINE_WAIT, %d "
                  "applies adopted in LINE_WAIT", OS, len(expected) // 2, pulses_sent, deferred)
    dut._log.info("cover: cp_rx_framing_resync")
    dut._log.info("cover: cp_cfg_adopt_line_wait (channel)")


@only("os16", timeout_time=150, timeout_unit="ms")
async def reset_in_operation_and_adoption(dut):
    """cp_reset_in_operation: reset in the middle of frames, twice, each
    segment against the model; an apply during a frame is adopted at the idle
    point after it, in the cycle the model gives, with the new rate used."""
    rng = random.Random("channel-rx-reset")
    bench = ChannelBench(dut)
    await bench.start()
    bit_ns = bit_ns_for(-0.01)
    for segment in range(3):
        cfg = cfg_for(data_bits=8, two_stop=1, parity=rng.choice([0, 1, 2]))
        await bench.apply(cfg)
        source = bench.source(8 + (cfg.parity != PAR_NONE), 2, bit_ns)
        data = [rng.getrandbits(8) for _ in range(12)]
        await bench.off_edge()
        source.write_nowait([word_for(value, cfg)[0] for value in data])
        # Mid-stream apply: half the rate, adopted at the next idle point.
        await Timer(rng.randint(2, 8) * bit_ns * 1000 + 500, unit="ps")
        slower = cfg_for(data_bits=8, two_stop=1, parity=cfg.parity,
                         baud_inc=BAUD_INC // 2 + segment)
        await bench.apply(slower)
        await bench.apply(cfg)
        if segment == 2:
            await source.wait()
            await Timer(3 * bit_ns, unit="ns")
            bench.check(f"segment {segment}")
            break
        await Timer(rng.randint(20, 60) * bit_ns + rng.randint(1, 19), unit="ns")
        reset_cycle = bench.cycle_now()
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        assert read_int(dut.frame_valid_o) == 0 and read_int(dut.hit_o) == 0
        frames = bench.check(f"segment {segment} up to reset", reset_cycle)
        dut._log.info("segment %d: reset in cycle %d, %d frames as the model", segment,
                      reset_cycle, len(frames))
        await bench.release()
        await source.wait()
    dut._log.info("cover: cp_reset_in_operation")


# ------------------------------------------------------------- 8x figures
def t3_placements(count):
    """(bit position, tick phase, fraction of a tick) for ``count`` frames:
    every tick phase 0..OS-1 of every bit position of an 8N1 frame (start,
    eight data bits, stop), in turn, each at a sub-tick fraction that steps
    through the tick."""
    out = []
    for index in range(count):
        position = index % 10
        phase = (index // 10) % OS
        fraction = ((index // (10 * OS)) * 0.37 + 0.05) % 1.0
        out.append((position, phase, fraction))
    return out


@only("t3_os8", timeout_time=400, timeout_unit="ms")
async def t3_every_tick_phase_os8(dut):
    """T3 at OVERSAMPLE 8 (cp_rx_t3_os8): 1,040 8N1 frames at 115,200 baud,
    each with one inverting pulse shorter than two ticks (1 up to
    ceil(2 x 54.25) = 109 clock samples) placed at tick phase
    0..7 of one bit position (start, data bits, stop), every pair of
    position and phase 13 times at sub-tick offsets spread over the tick;
    then 200 such pulses on an idle line. Zero changed bits, zero false
    frames, every frame and the line as the model gives them."""
    rng = random.Random("channel-rx-t3-os8")
    bench = ChannelBench(dut)
    await bench.start()
    cfg = cfg_for(data_bits=8, two_stop=0)
    await bench.apply(cfg)
    bit_ns = bit_ns_for(0)
    bit_ps = bit_ns * 1000
    tick_ps = bit_ps / OS
    under_max = math.ceil(2 * TICK_CYCLES)    # clock samples of a pulse shorter than 2P
    placements = t3_placements(1040)
    sent, pulses = [], []

    def glitch(index, start_ps):
        position, phase, fraction = placements[index]
        width = rng.randint(1, under_max) * PERIOD_PS
        into_bit = on_ns_grid((phase + fraction) * tick_ps)
        # Keep the pulse inside the frame: the stop bit's pulse ends in it.
        into_bit = min(into_bit, on_ns_grid(bit_ps - width - PERIOD_PS)) \
            if position == 9 else into_bit
        pulses.append((position, phase, width, into_bit))
        return position * bit_ps + into_bit, width

    sent = [rng.getrandbits(8) for _ in placements]
    await send(bench, cfg, sent, bit_ns, gap_bits=1, glitch=glitch)
    await Timer(bit_ps * 2, unit="ps")
    bench.check("T3 8x pulses in frames")
    changed = []
    for index, ((_, frame), data) in enumerate(zip(bench.frames, sent)):
        if frame.data != data or frame.parity_err or frame.framing_err or frame.brk:
            position, phase, width, into_bit = pulses[index]
            changed.append((index, position, phase, width // PERIOD_PS))
    by_place = {}
    for _, position, phase, _ in changed:
        by_place.setdefault((position, phase), 0)
        by_place[(position, phase)] += 1
    dut._log.info("T3 8x: %d frames, each with a pulse under two ticks at every (bit, tick "
                  "phase) 13 times: %d frames changed, %d frames received; changed by "
                  "(bit position, tick phase): %s", len(sent), len(changed), len(bench.frames),
                  dict(sorted(by_place.items())))
    combos = {(p, ph) for p, ph, _, _ in pulses}
    assert len(combos) == 10 * OS, f"{len(combos)} of {10 * OS} placements"
    assert len(bench.frames) == len(sent), \
        f"T3 8x: {len(bench.frames)} frames for {len(sent)} sent (a false or lost frame)"
    assert not changed, (f"T3 8x: {len(changed)} of {len(sent)} frames changed by a pulse under "
                         f"two ticks; first (frame, bit position, tick phase, clocks): "
                         f"{changed[:6]}")
    # Idle line: no pulse under two ticks starts a frame.
    before = len(bench.frames)
    await bench.off_edge()
    for _ in range(200):
        await bench.line.pulse(rng.randint(1, under_max) * PERIOD_PS)
        await Timer(on_ns_grid(4 * tick_ps) + rng.randint(0, 60) * PERIOD_PS, unit="ps")
    await Timer(on_ns_grid(4 * tick_ps), unit="ps")
    bench.check("T3 8x idle pulses")
    assert len(bench.frames) == before and not bench.model_false_starts, \
        "T3 8x: a pulse under two ticks on an idle line started a frame"
    dut._log.info("cover: cp_rx_t3_os8")


async def t2_batch(bench, rng, offset, count):
    """``count`` random 8N2 frames from a sender off by ``offset`` (groups of
    back-to-back frames, random idle between them); returns (byte errors,
    real offset). The receiver's frames are counted from the call on."""
    bit_ns = bit_ns_for(offset)
    real = NOMINAL_BIT_PS / 1000 / bit_ns - 1
    source = bench.source(8, 2, bit_ns)
    first = len(bench.frames)
    sent = []
    while len(sent) < count:
        group = [rng.getrandbits(8) for _ in range(min(rng.randint(1, 40), count - len(sent)))]
        sent += group
        await bench.off_edge()
        source.write_nowait(group)
        await source.wait()
        await bench.idle_ns(rng.choice([0, 0, 1, 100, 2000, 3 * bit_ns, 11 * bit_ns]))
    await bench.idle_ns(3 * bit_ns)
    return byte_errors(bench.frames[first:], sent), real


# T2's figure at 8x (the target itself is a 16x figure): the largest sender
# offsets, in steps of 0.25 %, with zero byte errors over 2,000 frames, found
# by a search over 300-frame steps from 2 % up (the first step with errors was
# -5.50 % and +3.75 %). The test re-measures the figure at those offsets.
T2_OS8_FIGURE = {-1: 0.0525, +1: 0.035}


async def t2_os8_figure(dut, sign):
    """8x, 8N2, 115,200 baud: 2,000 frames at the figure's sender offset, zero
    byte errors; every frame also against the model."""
    rng = random.Random(f"channel-rx-t2-os8-{sign:+d}")
    bench = ChannelBench(dut)
    await bench.start()
    await bench.apply(cfg_for(data_bits=8, two_stop=1))
    errors, real = await t2_batch(bench, rng, sign * T2_OS8_FIGURE[sign], 2000)
    dut._log.info("T2 8x figure: sender %+.3f%%: %d byte errors in 2000 frames", 100 * real,
                  errors)
    assert errors == 0, f"T2 8x: {errors} byte errors at {100 * real:+.3f}%"
    bench.check(f"T2 8x {sign:+d}")
    dut._log.info("cover: cp_rx_rate_os8")


@only("t2_os8_minus", timeout_time=1500, timeout_unit="ms")
async def t2_os8_minus(dut):
    """cp_rx_rate_os8: T2's figure at 8x, sender slow."""
    await t2_os8_figure(dut, -1)


@only("t2_os8_plus", timeout_time=1500, timeout_unit="ms")
async def t2_os8_plus(dut):
    """cp_rx_rate_os8: T2's figure at 8x, sender fast."""
    await t2_os8_figure(dut, +1)


# ------------------------------------------------------- T3 sweep (spec 4.2, 4.3)
# Tick periods of the sweep, at this variant's OVERSAMPLE and ACC_W:
# 115,200 baud (27.127 clocks at 16x, 54.254 at 8x) and a fast rate whose
# tick is 3.3 clocks.
T3_FAST_TICK_CYCLES = 3.3
# Bit times of idle line between frames; the idle pulse before a frame lies
# this many ticks before its start edge: late enough that a frame it started
# would be dropped by re-qualification just before the real start edge, so
# that the real frame's idle count (idle_gap 1) misses a bit time and its
# gap flag reads 0 (spec 4.3, "Idle gap"); early enough to be dropped in time.
T3_GAP_BITS = 1.5
T3_IDLE_LEAD_TICKS = {16: 13, 8: 9}
T3_LONGEST_REPEATS = 4


def t3_increment(rate):
    """baud_inc at this variant's ACC_W for "115200", "fast" or a tick period
    in clocks."""
    if rate == "115200":
        return baud_inc_for(BAUD, OS, acc_w=ACC_W_PARAM)
    return round((1 << ACC_W_PARAM) / (T3_FAST_TICK_CYCLES if rate == "fast" else rate))


async def t3_channel(dut, increment, **fields):
    """The channel bench started and cfg_for(baud_inc=increment, **fields)
    adopted. Returns the bench, the tick grid, the tick period P and the bit
    time in ps."""
    bench = ChannelBench(dut)
    await bench.start()
    await bench.apply(cfg_for(baud_inc=increment, **fields))
    grid = TickGrid(bench.adopts[-1], increment)
    period = (1 << ACC_W_PARAM) / increment
    return bench, grid, period, OS * period * PERIOD_PS


def sample_tick_index(position):
    """Spec 4.3's sampling points, in ticks after the HUNT->START cycle, for
    position 0 (start re-qualification), 1..8 (data bits), 9 (stop) of an
    8N1 frame, on a clean line (lead 0 at 8x)."""
    return (8 + 16 * position) if OS == 16 else (4 + 8 * position)


class TickGrid:
    """The channel's tick cycles (spec 3): the accumulator at 0 with no
    increment until the adoption, the increment from the cycle after it."""

    def __init__(self, adopt_cycle, increment):
        self.acc = PhaseAccumulator(ACC_W_PARAM, 0)
        self.acc.set_inc(adopt_cycle + 1, increment)
        self.ticks = [self.acc.next_tick_after(adopt_cycle + 1)]

    def upto(self, cycle):
        while self.ticks[-1] <= cycle:
            self.ticks.append(self.acc.next_tick_after(self.ticks[-1]))

    def at_or_after(self, cycle, count):
        """``count`` ticks from ``cycle`` on."""
        self.upto(cycle)
        index = bisect.bisect_left(self.ticks, cycle)
        while len(self.ticks) < index + count:
            self.ticks.append(self.acc.next_tick_after(self.ticks[-1]))
        return self.ticks[index:index + count]

    def before(self, cycle, count):
        """The ``count``-th tick before ``cycle``."""
        self.upto(cycle)
        index = bisect.bisect_left(self.ticks, cycle)
        return self.ticks[index - count]


def t3_edges(bench, start_ps, bit_ps, width):
    """The bit edges on rx_i of a frame of ``width`` bits from start_ps (and
    the end of its last bit), and the cycles in which the synchronized line
    shows them."""
    edge_times = [t3_off_clock(bench, start_ps + position * bit_ps)
                  for position in range(width + 1)]
    return edge_times, [bench.cycle_of(t) + 1 for t in edge_times]


def t3_bits(data, tail=(1,)):
    """The levels of a frame's bits: the start bit, eight data bits and
    ``tail`` (parity and stop bits)."""
    return [0] + [(data >> k) & 1 for k in range(8)] + list(tail)


def t3_not_as_sent(received, sent):
    """Indices of the frames sent whose records are not exactly one, with
    their data and no parity error, framing error, break or trigger."""
    return [index for index, got in enumerate(received)
            if [(f.data, f.parity_err, f.framing_err, f.brk, f.trigger) for f in got] !=
            [(sent[index], 0, 0, 0, 0)]]


def t3_received(bench, starts):
    """The records of each frame sent, by the frame in whose span (from its
    entry in ``starts``, a cycle) each became valid."""
    received = [[] for _ in starts]
    for cycle, frame in bench.frames:
        received[max(bisect.bisect_right(starts, cycle) - 1, 0)].append(frame)
    return received


def t3_off_clock(bench, time_ps):
    """Sender changes keep 1 ns clear of the clock edges, at which the
    pulses change (mid-cycle, on the falling edge)."""
    time_ps = int(round(time_ps))
    into_half = (time_ps - bench.edge0_ps) % (PERIOD_PS // 2)
    if into_half < 1000:
        time_ps += 1000 - into_half
    elif into_half > PERIOD_PS // 2 - 1000:
        time_ps += PERIOD_PS // 2 + 1000 - into_half
    return time_ps


async def t3_drive(bench, levels, pulses):
    """The sender's (time in ps, level) changes and the inverting pulses
    (first cycle in which the synchronized line shows it, clock samples),
    each pulse edge at the moment sampled first by the rising edge of the
    cycle before."""
    events = [(time_ps, "level", level) for time_ps, level in levels]
    for first, length in pulses:
        for cycle in (first - 1, first + length - 1):
            events.append((bench.edge0_ps + cycle * PERIOD_PS - PERIOD_PS // 2, "invert", 0))
    for time_ps, kind, level in sorted(events):
        wait = time_ps - now_ps()
        if wait > 0:
            await Timer(wait, unit="ps")
        if kind == "level":
            bench.line.value = level
        else:
            bench.line.inverted ^= 1
            bench.line._update()


def t3_frame_plan(combos):
    """The frames of a sweep as (combination of the idle pulse before the
    frame or None, {bit position: combination of its pulse}), positions 0
    (start) .. 9 (stop). At 16x every frame carries one combination in every
    bit and before it. At 8x a pulse in the start bit moves the start
    estimate, and spec 4.3's margins hold for one pulse per frame, so a
    start-bit pulse is the frame's only one (with the idle pulse before
    it); the data and stop bits carry three combinations in three
    consecutive positions each, whose votes never see another's pulse."""
    if OS == 16:
        return [(combo, dict.fromkeys(range(10), combo)) for combo in combos]
    plan = []
    for index in range(0, len(combos), 3):
        group = combos[index:index + 3]
        plan += [(combo, {0: combo}) for combo in group]
        plan.append((None, {1 + 3 * slot + k: combo for slot, combo in enumerate(group)
                            for k in range(3)}))
    return plan


async def t3_sweep(dut, rate, lengths, repeats, seed, longest_repeats=T3_LONGEST_REPEATS):
    """8N1 frames at the nominal rate with idle_gap 1 carrying single
    inverting pulses, one per (pulse length in clock samples, tick phase)
    combination of the sweep (``repeats`` times over, the two longest
    lengths ``longest_repeats`` times more) in every bit position and on the
    idle line before a frame (t3_frame_plan). A pulse in a bit starts
    ``phase`` clocks after the tick four, three or two ticks (by position)
    before the bit's sample tick; on the idle line ``phase`` clocks after a
    tick. Lengths up to ceil(2P): pulses shorter than two ticks. No bit may
    change and no frame may start on the idle line (each frame's gap flag
    is 1): against the bytes sent and the model. A stop bit's pulse starts
    on or after the tick four before its sample tick and ends before that
    tick; t3_stop_sweep covers the three tick samples that end there."""
    rng = random.Random(seed)
    bench, grid, period, bit_ps = await t3_channel(dut, t3_increment(rate), idle_gap=1)
    phases = math.ceil(period)
    limit = math.ceil(2 * period)
    combos = [(length, phase) for length in lengths for phase in range(phases)] * repeats
    # The longest pulses can cover three ticks: again at other accumulator phases.
    extra = [(length, phase) for length in lengths if length >= limit - 1
             for phase in range(phases)] * longest_repeats
    combos += extra
    plan = t3_frame_plan(combos)
    lead = T3_IDLE_LEAD_TICKS[OS]

    def off_clock(time_ps):
        return t3_off_clock(bench, time_ps)

    sent, starts, clean_start, shifted = [], [], [], 0
    frame_pulses, frame_edges = [], []
    in_frames = on_idle = 0
    await bench.off_edge()
    frame_ps = now_ps() + 4 * bit_ps
    for index, (idle_combo, bit_combos) in enumerate(plan):
        data = rng.getrandbits(8)
        start_ps = off_clock(frame_ps)
        edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, 10)
        low = grid.at_or_after(sync_edges[0], 3)
        start_cycle = low[2] + 1          # HUNT->START on a clean line (spec 4.2, 4.3)
        ticks = [low[2]] + grid.at_or_after(start_cycle + 1, sample_tick_index(9) + 1)
        pulses = []
        if idle_combo is not None:
            length, phase = idle_combo
            pulses.append((grid.before(sync_edges[0], lead) + phase, length))
            on_idle += 1
        moves_start = False
        for position, (length, phase) in sorted(bit_combos.items()):
            offset = (position if position else index) % 3
            first = ticks[sample_tick_index(position) - 4 + offset] + phase
            # Keep the pulse in its bit: one clean clock before the next edge.
            over = first + length + 1 - sync_edges[position + 1]
            if over > 0:
                first -= over
                shifted += 1
            assert first > sync_edges[position], (position, first, sync_edges[position])
            moves_start |= first <= start_cycle
            pulses.append((first, length))
            in_frames += 1
        await t3_drive(bench, zip(edge_times, t3_bits(data)), pulses)
        sent.append(data)
        starts.append(start_cycle)
        clean_start.append(not moves_start)
        frame_pulses.append(pulses)
        frame_edges.append(sync_edges[0])
        frame_ps = start_ps + (10 + T3_GAP_BITS) * bit_ps
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, starts)

    def combos_of(index):
        idle_combo, bit_combos = plan[index]
        return sorted(set(bit_combos.values()) | ({idle_combo} if idle_combo else set()))

    changed = [(index, combos_of(index)) for index, (got, data) in enumerate(zip(received, sent))
               if len(got) != 1 or got[0].data != data or got[0].parity_err
               or got[0].framing_err or got[0].brk]
    started = [(index, plan[index][0]) for index, got in enumerate(received)
               if any(not frame.gap for frame in got)]
    label = f"T3 sweep {OS}x, {rate} (P {period:.3f})"
    dut._log.info("%s: %d combinations of pulse length %d..%d clock samples (ceil(2P) = %d) and "
                  "tick phase (%d phases), %d times over, %d more for the lengths ceil(2P) - 1 "
                  "and ceil(2P): %d frames, %d pulses in them (%d moved earlier to stay in their "
                  "bit), %d on the idle line; %d records, %d frames with a changed bit or not "
                  "one record, %d after a frame started on the idle line (gap flag 0); first "
                  "(frame, combinations): %s %s", label, len(lengths) * phases, lengths[0],
                  lengths[-1], limit, phases, repeats, len(extra), len(sent), in_frames, shifted,
                  on_idle, len(bench.frames), len(changed), len(started), changed[:3], started[:3])
    for index, _ in changed[:3]:
        dut._log.warning("%s: frame %d sent %#04x, received %s", label, index, sent[index],
                         received[index])
    assert lengths[-1] <= limit, f"{label}: lengths beyond ceil(2P)"
    model_frames = bench.check(label)
    for cycle in bench.model_false_starts[:3]:
        # The frames sent before and after the false start, their pulses and
        # the ticks around it, to name the case.
        index = bisect.bisect_right(starts, cycle)
        start = max(c for c, _ in bench.model_starts if c < cycle)
        near = grid.at_or_after(grid.before(start, 6), 14)
        changes = [(c + 1, level) for c, level in bench.transitions() if near[0] <= c + 1 <= cycle]
        dut._log.warning("%s: false start in cycle %d of a start in cycle %d (lead %s); ticks "
                         "%s; sync_i changes (cycle, level) %s", label, cycle, start,
                         dict(bench.model_starts)[start], near, changes)
        for other in (index - 1, index):
            if 0 <= other < len(sent):
                dut._log.warning("%s: frame %d sent %#04x, sync_i start edge in cycle %d, "
                                 "bit %d clocks, pulses (first cycle, clock samples) %s",
                                 label, other, sent[other], frame_edges[other],
                                 round(bit_ps / PERIOD_PS), frame_pulses[other])
    assert len(bench.frames) == len(sent), \
        f"{label}: {len(bench.frames)} records for {len(sent)} frames sent"
    assert not changed, f"{label}: {len(changed)} frames with a changed bit, first {changed[:4]}"
    assert not started, (f"{label}: {len(started)} idle pulses started a frame (gap 0), first "
                         f"{started[:6]}")
    moved = [index for index, frame in enumerate(model_frames)
             if clean_start[index] and frame.start_cycle != starts[index]]
    assert not moved, f"{label}: frames {moved[:6]} did not start where the sweep placed them"
    assert not bench.model_false_starts, f"{label}: the model saw a false start"
    # Frames whose last stop sample read 1 while a pulse still held the
    # filtered line low: LINE_WAIT, not HUNT (spec 4.3, STOP1).
    low_line = [bisect.bisect_right(starts, cycle) - 1 for cycle in bench.model_stop_high_line_low]
    dut._log.info("%s: %d frames as sent and as the model, %d with a start-bit pulse before the "
                  "start cycle of a clean line, %d completed with the stop sample 1 on a low "
                  "filtered line (frames %s)", label, len(sent), clean_start.count(False),
                  len(low_line), low_line[:8])
    return len(sent), in_frames, on_idle


def t3_lengths(rate, part=0, parts=1):
    """Pulse lengths 1..ceil(2P) in clock samples, or the part-th of
    ``parts`` consecutive slices of them (so that a long sweep runs as
    variants in parallel)."""
    limit = math.ceil(2 * (1 << ACC_W_PARAM) / t3_increment(rate))
    bounds = [1 + limit * index // parts for index in range(parts + 1)]
    return list(range(bounds[part], bounds[part + 1]))


@only("t3_sweep_os16", timeout_time=4000, timeout_unit="ms")
async def t3_sweep_115200_os16(dut):
    """T3 at 16x, 115,200 baud (ACC_W 24, baud_inc 618,475, P = 27.127):
    pulses of 1..55 clock samples at every tick phase 0..27, in every bit of
    an 8N1 frame and on the idle line before it (the lengths 54 and 55 at
    four more accumulator phases): no bit changed, no frame started."""
    await t3_sweep(dut, "115200", t3_lengths("115200"), 1, "channel-rx-t3-sweep-115200-os16")


@only("t3_sweep_os16", timeout_time=1000, timeout_unit="ms")
async def t3_sweep_fast_os16(dut):
    """T3 at 16x, tick period 3.3 clocks: pulses of 1..7 clock samples at
    every tick phase, 20 times over at changing accumulator phases."""
    await t3_sweep(dut, "fast", t3_lengths("fast"), 20, "channel-rx-t3-sweep-fast-os16")


# The 8x sweep at 115,200 baud in four variants, by pulse length.
T3_OS8_PARTS = ("t3_sweep_os8_a", "t3_sweep_os8_b", "t3_sweep_os8_c", "t3_sweep_os8_d")


@only(*T3_OS8_PARTS, timeout_time=5000, timeout_unit="ms")
async def t3_sweep_115200_os8(dut):
    """T3 at 8x, 115,200 baud (ACC_W 32, P = 54.254): pulses at every tick
    phase 0..54, each in the start bit, in three data or stop bits and on
    the idle line (t3_frame_plan); the variants _a to _d take the lengths
    1..27, 28..54, 55..81 and 82..109 clock samples (109 = ceil(2P))."""
    part = T3_OS8_PARTS.index(VARIANT)
    await t3_sweep(dut, "115200", t3_lengths("115200", part, len(T3_OS8_PARTS)), 1,
                   f"channel-rx-t3-sweep-115200-os8-part-{part}")


@only("t3_sweep_os8_a", timeout_time=1000, timeout_unit="ms")
async def t3_sweep_fast_os8(dut):
    """T3 at 8x, tick period 3.3 clocks (ACC_W 32): pulses of 1..7 clock
    samples at every tick phase, 20 times over, each in the start bit, in
    three data or stop bits and on the idle line."""
    await t3_sweep(dut, "fast", t3_lengths("fast"), 20, "channel-rx-t3-sweep-fast-os8")


# ----------------------------------------- T3 on the stop samples (spec 4.3)
# A pulse under two ticks reaches three tick samples only from the clock of
# the first to the clock of the third (spec 4.2); for the three that end at a
# stop sample tick, the clock after them is the stop decision's own sample at
# 8x. Each stop-sample pulse starts on the clock of the tick two before the
# sample tick ("first"), ends on the clock of the sample tick ("last") or on
# the clock after it ("after"), or covers exactly those three tick samples
# ("three", in a frame moved by whole ticks until they span floor(2P) clocks).
T3_STOP_PLACEMENTS = ("first", "last", "after")
T3_STOP_THREE_REPEATS = 4
# Per stop-bit count, the levels sent in the stop positions of each kind of
# frame; every stop position carries a pulse of the other level. A frame
# with its second stop low carries zero data, so that a first stop read low
# shows as a break.
T3_STOP_KINDS = {1: ((1,), (0,)), 2: ((1, 1), (1, 0))}


def t3_stop_pulse(placement, length, first_tick, sample_tick):
    """(first cycle, clock samples) of a stop-sample pulse, from the tick two
    before the stop sample tick and that tick itself."""
    if placement == "first":
        return first_tick, length
    if placement == "last":
        return sample_tick - length + 1, length
    if placement == "after":
        return sample_tick - length + 2, length
    return first_tick, sample_tick - first_tick + 1


def t3_stop_frame(bench, grid, period, start_ps, width, placed):
    """A stop-sweep frame of ``width`` bits from start_ps at tick period
    ``period``, moved by whole ticks until the three tick samples ending at
    the sample tick of each stop position placed "three" span floor(2P)
    clocks at most. Returns the start time, the bit edges (and the end of
    the last stop bit) on rx_i, the cycles in which the synchronized line
    shows them, the HUNT->START cycle of a clean line, per stop position
    (the tick two before its sample tick, its sample tick), and the ticks
    moved."""
    limit = math.ceil(2 * period)
    bit_ps = OS * period * PERIOD_PS
    positions = list(range(9, width))
    for moved in range(4 * OS):
        edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, width)
        low = grid.at_or_after(sync_edges[0], 3)
        start_cycle = low[2] + 1      # HUNT->START on a clean line
        ticks = [low[2]] + grid.at_or_after(start_cycle + 1, sample_tick_index(width - 1) + 1)
        samples = [(ticks[sample_tick_index(position) - 2], ticks[sample_tick_index(position)])
                   for position in positions]
        if all(last - first < limit for (first, last), position in zip(samples, positions)
               if placed[position] == "three"):
            return start_ps, edge_times, sync_edges, start_cycle, samples, moved
        start_ps = t3_off_clock(bench, start_ps + period * PERIOD_PS)
    raise AssertionError(f"no two tick periods of {limit - 1} clocks at {placed}")


def t3_stop_pulses(sync_edges, samples, stops, placed, length, pulses_by, three_by):
    """The pulses (first cycle, clock samples) of a stop-sweep frame, one per
    stop position, counted by (stop 1 or 2, pulse level) in pulses_by and,
    when on exactly the three tick samples, in three_by."""
    pulses = []
    for position, level, (first_tick, sample_tick) in zip(range(9, 9 + len(stops)), stops,
                                                          samples):
        first, clocks = t3_stop_pulse(placed[position], length, first_tick, sample_tick)
        # The pulse stays in its bit, one clean clock before the next edge.
        assert sync_edges[position] < first and first + clocks + 1 <= sync_edges[position + 1], \
            (position, first, clocks, sync_edges[position:position + 2])
        pulses.append((first, clocks))
        key = (position - 8, 1 - level)
        pulses_by[key] = pulses_by.get(key, 0) + 1
        if first == first_tick and first + clocks - 1 == sample_tick:
            three_by[key] = three_by.get(key, 0) + 1
    return pulses


async def t3_stop_start(dut, rate, lengths, repeats):
    """The channel bench of the stop sweep at ``rate``, started with 8N1 and
    the framing and break triggers on, and the sweep's (placement, pulse
    length) combinations in the order sent. Returns the bench, the cfg_for
    settings other than two_stop, the tick grid, the tick period P,
    ceil(2P), the bit time in ps and the combinations."""
    increment = t3_increment(rate)
    triggers = dict(trig_framing_en=1, trig_break_en=1)
    settings = dict(baud_inc=increment, **triggers)
    bench, grid, period, bit_ps = await t3_channel(dut, increment, two_stop=0, **triggers)
    limit = math.ceil(2 * period)
    combos = [(placement, length) for length in lengths for placement in T3_STOP_PLACEMENTS]
    if limit in lengths:
        combos += [("three", limit)] * T3_STOP_THREE_REPEATS
    combos *= repeats
    return bench, settings, grid, period, limit, bit_ps, combos


async def t3_stop_sweep(dut, rate, lengths, repeats, seed):
    """8N1, then 8N2 frames at the nominal rate, one per (placement, pulse
    length) combination (T3_STOP_PLACEMENTS for each length, then "three"
    T3_STOP_THREE_REPEATS times when the lengths reach ceil(2P), on one stop
    position of a frame in turn and "first" on the other; ``repeats`` times
    over) and per kind (T3_STOP_KINDS), every stop position with its pulse.
    Data alternately 0 and random non-zero (0 with the second stop low).
    Each frame starts 0 to ceil(P) - 1 clocks after the last (a new
    accumulator phase), one bit later after a last stop sent low, two after
    a break, and at least four ticks after the end of a low pulse on a last
    stop bit sent high. The framing and break triggers are on. Each frame
    gives one record, with data, framing error, break and trigger as sent,
    and every frame and hit is as the model gives it."""
    rng = random.Random(seed)
    bench, settings, grid, period, limit, bit_ps, combos = await t3_stop_start(
        dut, rate, lengths, repeats)
    assert math.floor(2 * period) + 1 == limit, \
        f"2P = {2 * period}: no pulse under 2P covers three tick samples"
    sent, starts, stop_ticks, expected, described = [], [], [], [], []
    pulses_by = {}              # (stop 1 or 2, pulse level) -> pulses
    three_by = {}               # the same for pulses on exactly the three tick samples
    moves = 0
    await bench.off_edge()
    frame_ps = now_ps() + 4 * bit_ps
    for stop_bits in (1, 2):
        if stop_bits == 2:
            await Timer(int(3 * bit_ps), unit="ps")
            await bench.apply(cfg_for(two_stop=1, **settings))
            await bench.off_edge()
            frame_ps = now_ps() + 4 * bit_ps
        width = 9 + stop_bits
        positions = list(range(9, width))
        for index, (placement, length) in enumerate(combos):
            for stops in T3_STOP_KINDS[stop_bits]:
                zero = index % 2 == 0 or stops == (1, 0)
                data = 0 if zero else rng.randint(1, 255)
                gap_ps = rng.randrange(math.ceil(period)) * PERIOD_PS
                start_ps = t3_off_clock(bench, frame_ps + gap_ps)
                # "three" on one stop position of the frame, in turn; "first"
                # with the same length on the other.
                target = positions[index % len(positions)]
                placed = {position: placement if placement != "three" or position == target
                          else "first" for position in positions}
                frame = t3_stop_frame(bench, grid, period, start_ps, width, placed)
                start_ps, edge_times, sync_edges, start_cycle, samples, moved = frame
                moves += moved
                pulses = t3_stop_pulses(sync_edges, samples, stops, placed, length, pulses_by,
                                        three_by)
                levels = list(zip(edge_times, t3_bits(data, stops)))
                brk = data == 0 and stops[0] == 0
                idle_bits = 0
                if stops[-1] == 0:
                    levels.append((edge_times[width], 1))
                    idle_bits = 2 if brk else 1
                await t3_drive(bench, levels, pulses)
                sent.append(data)
                starts.append(start_cycle)
                stop_ticks.append(samples[0][1])
                # The error triggers fire on a first stop read low (spec 5.1).
                expected.append((data, int(0 in stops and not brk), int(brk), int(stops[0] == 0)))
                described.append((f"8N{stop_bits}", stops, placement, pulses))
                frame_ps = start_ps + (width + idle_bits) * bit_ps
                # A low pulse on the last stop bit loads and locks the
                # start-edge register (spec 4.4); less than three ticks before
                # the next start edge it would be that frame's start edge and
                # leave the filter short (at 16x the frame can then be placed
                # up to two ticks early, spec 4.2; t3_stop_behind sends frames
                # there). Four ticks of high line hold a high run the filter
                # passes (three tick samples and a clock more), so that the
                # next frame starts on its own edge, where placed.
                first, clocks = pulses[-1]
                if stops[-1] == 1:
                    pulse_end_ps = bench.edge0_ps + (first + clocks) * PERIOD_PS
                    frame_ps = max(frame_ps, pulse_end_ps + 4 * period * PERIOD_PS)
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, starts)
    wrong = [index for index, got in enumerate(received)
             if [(f.data, f.framing_err, f.brk, f.trigger, f.parity_err) for f in got] !=
             [expected[index] + (0,)]]
    label = f"T3 stop samples {OS}x, {rate} (P {period:.3f})"
    per_kind = {stop_bits: len(T3_STOP_KINDS[stop_bits]) * len(combos) for stop_bits in (1, 2)}
    dut._log.info("%s: %d combinations (pulse lengths %d..%d clock samples, ceil(2P) = %d, each "
                  "placed %s, and %d on exactly the three tick samples ending at the stop sample "
                  "tick, from frames moved %d ticks), %d times over: %d frames (8N1 %d, 8N2 %d); "
                  "pulses (stop bit, pulse level): %s, of them on exactly the three tick "
                  "samples: %s; %d records, %d frames not as sent", label, len(combos) // repeats,
                  lengths[0], lengths[-1], limit, "/".join(T3_STOP_PLACEMENTS),
                  combos.count(("three", limit)) // repeats, moves, repeats, len(sent),
                  per_kind[1], per_kind[2], dict(sorted(pulses_by.items())),
                  dict(sorted(three_by.items())), len(bench.frames), len(wrong))
    for index in wrong[:4]:
        dut._log.warning("%s: frame %d %s stops %s, %s pulses (first cycle, clock samples) %s; "
                         "sent (data, framing, break, trigger) %s, received %s", label, index,
                         described[index][0], described[index][1], described[index][2],
                         described[index][3], expected[index], received[index])
    assert lengths[-1] <= limit, f"{label}: lengths beyond ceil(2P)"
    if limit in lengths:
        assert len(three_by) == len(pulses_by), f"{label}: exact three-tick pulses {three_by}"
    assert len(bench.frames) == len(sent), \
        f"{label}: {len(bench.frames)} records for {len(sent)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {wrong[:6]}"
    model_frames = bench.check(label)
    # The pulses lie on the stop samples the receiver takes: the stop strobe
    # is the first stop sample tick at 16x and the cycle after it at 8x
    # (spec 4.3). A pulse close to the next start edge may move that edge's
    # flip, and the 8x lead keeps the samples in place (spec 4.2, 4.3).
    misplaced = [index for index, frame in enumerate(model_frames)
                 if frame.strobe_cycle != stop_ticks[index] + (OS == 8)]
    assert not misplaced, (
        f"{label}: frames with the stop strobe off the sweep's first stop sample tick, first "
        f"(frame, strobe, tick, frame sent): " + "; ".join(
            f"{index}, {model_frames[index].strobe_cycle}, {stop_ticks[index]}, "
            f"{described[index]}" for index in misplaced[:3]))
    assert not bench.model_false_starts, f"{label}: the model saw a false start"
    dut._log.info("%s: %d frames as sent and as the model", label, len(sent))


@only("t3_sweep_os16", timeout_time=400, timeout_unit="ms")
async def t3_stop_sweep_115200_os16(dut):
    """T3 on the stop samples at 16x, 115,200 baud (P = 27.127): pulses of
    1..55 clock samples on the three tick samples that end at each stop
    sample tick, both levels, 8N1 and 8N2 (t3_stop_sweep)."""
    await t3_stop_sweep(dut, "115200", t3_lengths("115200"), 1, "channel-rx-t3-stop-115200-os16")


@only(*T3_OS8_PARTS, timeout_time=300, timeout_unit="ms")
async def t3_stop_sweep_115200_os8(dut):
    """T3 on the stop samples at 8x, 115,200 baud (P = 54.254): as the 16x
    case, the variants _a to _d taking the lengths 1..27, 28..54, 55..81 and
    82..109 clock samples."""
    part = T3_OS8_PARTS.index(VARIANT)
    await t3_stop_sweep(dut, "115200", t3_lengths("115200", part, len(T3_OS8_PARTS)), 1,
                        f"channel-rx-t3-stop-115200-os8-part-{part}")


@only("t3_sweep_os8_a", timeout_time=200, timeout_unit="ms")
async def t3_stop_sweep_fast_os8(dut):
    """T3 on the stop samples at 8x, tick period 3.3 clocks: pulses of 1..7
    clock samples, 20 times over at changing accumulator phases."""
    await t3_stop_sweep(dut, "fast", t3_lengths("fast"), 20, "channel-rx-t3-stop-fast-os8")


# ------------------- T3 on the stop samples, the next frame right behind (spec 4.3)
# A low pulse on a last stop bit, less than three ticks before the start edge
# of a frame right behind it, is that frame's start edge (spec 4.4) and leaves
# the filter short. At 8x the frame behind is placed for its own start edge
# (spec 4.3, margins), or one tick before it where the base edge of spec 4.3
# says so (t3_behind_shift), and one pulse under two ticks in a data or stop
# bit changes no bit; at 16x the stop pulse ends mid-bit, six tick samples of
# high line before the frame behind, which starts as on a clean line. The frame
# behind carries one pulse, of the other level than its bit, where the votes
# of a frame placed three ticks early would take it: "early" from the clock of
# tick sample 1 of a bit whose level differs from the bit before it (tick
# sample 0 is the first to show the bit), "stop" the same in the first stop
# bit after a 0 in data bit 7; or where the votes of a frame placed late would
# take it: "late", ending on the clock of the last tick sample of a bit whose
# level differs from the bit after it (earlier by the clocks it needs to end
# one clean clock before the next edge). The "three" forms cover exactly tick
# samples 1..3, or the last three, of a bit whose ticks there span floor(2P)
# clocks (in no such bit: ceil(2P) clock samples from the same clock); the
# others have the length of the stop pulse in front of them. (shape, pulse
# level), in turn:
T3_BEHIND_KINDS = (("early", 0), ("early", 1), ("early three", 0), ("early three", 1),
                   ("late", 0), ("late", 1), ("late three", 0), ("late three", 1),
                   ("stop", 0), ("stop three", 0))


def t3_behind_pulse(grid, kind, length, limit, sync_edges, turn):
    """The pulse of a frame behind a stop pulse: (bit position, (first cycle,
    clock samples), on exactly three tick samples, moved earlier to stay in
    its bit). ``turn`` chooses among the bit positions (1..8 data, 9 the
    first stop bit) that the kind allows, and that fit for a "three" form."""
    shape, level = kind
    if shape.startswith("stop"):
        allowed = [9]
    elif shape.startswith("early"):
        allowed = list(range(1 if level == 0 else 2, 9))     # the start bit is 0
    else:
        allowed = list(range(1, 8 if level == 0 else 9))     # the stop bit is 1

    def place(position, exact):
        ticks = grid.at_or_after(sync_edges[position], OS)
        if shape.startswith("late"):
            first_tick, last_tick = ticks[OS - 3], ticks[OS - 1]
            first = first_tick if exact else last_tick - length + 1
        else:
            first_tick, last_tick = ticks[1], ticks[3]
            first = first_tick
        clocks = last_tick - first_tick + 1 if exact else length
        # Clear of the next edge by one clean clock.
        return first, clocks, first + clocks + 1 - sync_edges[position + 1]

    def fits(position):
        _, clocks, over = place(position, True)
        return clocks <= limit and over <= 0

    if shape.endswith("three"):
        fitting = [position for position in allowed if fits(position)]
        if fitting:
            position = fitting[turn % len(fitting)]
            first, clocks, _ = place(position, True)
            return position, (first, clocks), True, False
        length = limit
    position = allowed[turn % len(allowed)]
    first, clocks, over = place(position, False)
    assert over <= 0 or shape.startswith("late"), (kind, position, first, clocks, sync_edges)
    return position, (first - max(over, 0), clocks), False, over > 0


def t3_behind_shift(grid, stop_tick, pulse, behind_first):
    """Ticks from the own start edge of the frame behind at 8x (B, its first
    low tick sample ``behind_first``) to the edge its samples are placed for:
    spec 4.3's base edge Y, the start edge being the stop pulse's (A, the
    first low tick sample of ``pulse``; S the last stop sample tick): B when
    A is before S and sync is high on S or the tick after it, else
    min(B, A + 2). For these pairs that is B but for A = S with B = S + 3,
    or A before S with sync low from S through B = S + 1: there B - 1."""
    first, clocks = pulse
    run = grid.at_or_after(min(first, stop_tick), 16)
    index = {cycle: k for k, cycle in enumerate(run)}
    a = index[grid.at_or_after(first, 1)[0]]
    s, b = index[stop_tick], index[behind_first]

    def low(k):
        return first <= run[k] < first + clocks or k >= b
    base = b if a < s and not (low(s) and low(s + 1)) else min(b, a + 2)
    return base - b


def t3_behind_data(rng, kind, position, stop_bits):
    """Random data with the levels the pulse's kind needs: the bit at
    ``position`` of the other level than the pulse, the bit before it (or
    after it, for "late") of the pulse's level."""
    shape, level = kind
    bits = [0] + [rng.getrandbits(1) for _ in range(8)] + [1] * stop_bits
    neighbour = position + 1 if shape.startswith("late") else position - 1
    for place, value in ((position, 1 - level), (neighbour, level)):
        if 1 <= place <= 8:
            bits[place] = value
    assert bits[position] == 1 - level and bits[neighbour] == level, (kind, position, bits)
    return sum(bit << k for k, bit in enumerate(bits[1:9]))


async def t3_stop_behind(dut, rate, lengths, repeats, seed):
    """Pairs of frames: the stop-sweep frame whose last stop bit is sent high
    with its low pulse (t3_stop_sweep: every placement and length, 8N1 and
    8N2 with both stop bits carrying one, ``repeats`` times over), then at
    once, from the end of that stop bit, a frame with one pulse of its own
    (T3_BEHIND_KINDS in turn). Data of the first frame alternately 0 and
    random non-zero, of the frame behind random with the levels its pulse
    needs. Each pair starts 0 to ceil(P) - 1 clocks after the frame before
    it, at least four ticks after the end of a low pulse on its last stop
    bit. The framing and break triggers are on. Each frame gives one record,
    with data, framing error, break and trigger as sent; every frame and hit
    is as the model gives it; the first frame of a pair has its stop strobe
    on the sweep's stop sample tick, and the frame behind on the one of its
    own start edge, at 8x one tick earlier where spec 4.3's base edge is
    one tick before it (t3_behind_shift)."""
    rng = random.Random(seed)
    bench, settings, grid, period, limit, bit_ps, combos = await t3_stop_start(
        dut, rate, lengths, repeats)
    sent, starts, stop_ticks, described = [], [], [], []
    pulses_by, three_by = {}, {}        # stop pulses of the first frames, as in the sweep
    kinds_by, kinds_three, positions_by = {}, {}, {}
    turns, shifts = {}, {}
    moves = shifted = 0
    await bench.off_edge()
    frame_ps = now_ps() + 4 * bit_ps
    for stop_bits in (1, 2):
        if stop_bits == 2:
            await Timer(int(3 * bit_ps), unit="ps")
            await bench.apply(cfg_for(two_stop=1, **settings))
            await bench.off_edge()
            frame_ps = now_ps() + 4 * bit_ps
        width = 9 + stop_bits
        positions = list(range(9, width))
        stops = (1,) * stop_bits
        for index, (placement, length) in enumerate(combos):
            data = 0 if index % 2 == 0 else rng.randint(1, 255)
            gap_ps = rng.randrange(math.ceil(period)) * PERIOD_PS
            target = positions[index % len(positions)]
            placed = {position: placement if placement != "three" or position == target
                      else "first" for position in positions}
            frame = t3_stop_frame(bench, grid, period, t3_off_clock(bench, frame_ps + gap_ps),
                                  width, placed)
            start_ps, edge_times, sync_edges, start_cycle, samples, moved = frame
            moves += moved
            pulses = t3_stop_pulses(sync_edges, samples, stops, placed, length, pulses_by,
                                    three_by)
            # The frame behind: its start edge where the last stop bit ends.
            kind = T3_BEHIND_KINDS[len(sent) // 2 % len(T3_BEHIND_KINDS)]
            behind_edges, behind_sync = t3_edges(bench, edge_times[width], bit_ps, width)
            turns[kind] = turns.get(kind, -1) + 1
            position, pulse, exact, moved_earlier = t3_behind_pulse(
                grid, kind, length, limit, behind_sync, turns[kind])
            shifted += moved_earlier
            behind_data = t3_behind_data(rng, kind, position, stop_bits)
            low = grid.at_or_after(behind_sync[0], 3)
            behind_start = low[2] + 1
            ticks = [low[2]] + grid.at_or_after(behind_start + 1, sample_tick_index(9) + 1)
            kinds_by[kind] = kinds_by.get(kind, 0) + 1
            kinds_three[kind] = kinds_three.get(kind, 0) + exact
            positions_by[position] = positions_by.get(position, 0) + 1
            levels = list(zip(edge_times, t3_bits(data, stops)))
            levels += list(zip(behind_edges, t3_bits(behind_data, stops)))
            await t3_drive(bench, levels, pulses + [pulse])
            sent += [data, behind_data]
            starts += [start_cycle, behind_start]
            # The first stop sample tick of each: the sweep's, and that of
            # the edge spec 4.3 places the frame behind for.
            shift = 0
            if OS == 8:
                shift = t3_behind_shift(grid, samples[-1][1], pulses[-1], low[0])
            shifts[shift] = shifts.get(shift, 0) + 1
            stop_ticks += [samples[0][1], ticks[sample_tick_index(9) + shift]]
            described += [(f"8N{stop_bits}", placement, pulses),
                          (f"8N{stop_bits} behind", kind, position, pulse)]
            frame_ps = behind_edges[width]
            if position == width - 1:
                # Its own low pulse on the last stop bit: the rule of the
                # sweep, four ticks of high line before the next pair.
                frame_ps = max(frame_ps, bench.edge0_ps + sum(pulse) * PERIOD_PS +
                               4 * period * PERIOD_PS)
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, starts)
    wrong = [index for index, got in enumerate(received)
             if [(f.data, f.framing_err, f.brk, f.trigger, f.parity_err) for f in got] !=
             [(sent[index], 0, 0, 0, 0)]]
    wrong_by = {}
    for index in wrong:
        name = "first" if index % 2 == 0 else "{} {}".format(*described[index][1])
        wrong_by[name] = wrong_by.get(name, 0) + 1
    label = f"T3 stop samples, next frame behind, {OS}x, {rate} (P {period:.3f})"
    dut._log.info("%s: %d combinations (pulse lengths %d..%d clock samples, ceil(2P) = %d, each "
                  "placed %s, and %d on exactly the three tick samples ending at the stop sample "
                  "tick, from frames moved %d ticks), %d times over: %d pairs (8N1 %d, 8N2 %d), "
                  "%d frames; stop pulses (stop bit, pulse level): %s, of them on exactly the "
                  "three tick samples: %s; pulses of the frames behind (shape, pulse level): %s, "
                  "of them on exactly three tick samples: %s, by bit position (9: first stop): "
                  "%s, %d moved earlier to stay in their bit; %d records, %d frames not as sent "
                  "(by the pulse of the frame behind, \"first\" for a pair's first frame): %s",
                  label, len(combos) // repeats, lengths[0], lengths[-1], limit,
                  "/".join(T3_STOP_PLACEMENTS), combos.count(("three", limit)) // repeats, moves,
                  repeats, len(sent) // 2, len(combos), len(combos), len(sent),
                  dict(sorted(pulses_by.items())), dict(sorted(three_by.items())),
                  {f"{shape} {level}": count for (shape, level), count in kinds_by.items()},
                  {f"{shape} {level}": count for (shape, level), count in kinds_three.items()
                   if shape.endswith("three")}, dict(sorted(positions_by.items())), shifted,
                  len(bench.frames), len(wrong), wrong_by)
    for index in wrong[:6]:
        dut._log.warning("%s: frame %d %s, sent %#04x, received %s; the pair's first frame: "
                         "%s", label, index, described[index], sent[index], received[index],
                         described[index - index % 2])
    assert lengths[-1] <= limit, f"{label}: lengths beyond ceil(2P)"
    assert all(kinds_three[kind] for kind in T3_BEHIND_KINDS if kind[0].endswith("three")), \
        f"{label}: a three-tick form never fitted: {kinds_three}"
    assert len(bench.frames) == len(sent), \
        f"{label}: {len(bench.frames)} records for {len(sent)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {wrong[:6]}"
    model_frames = bench.check(label)
    misplaced = [index for index, frame in enumerate(model_frames)
                 if frame.strobe_cycle - (OS == 8) != stop_ticks[index]]
    assert not misplaced, (
        f"{label}: frames with the stop strobe off their first stop sample tick, first (frame, "
        f"strobe, ticks, frame sent): " + "; ".join(
            f"{index}, {model_frames[index].strobe_cycle}, {stop_ticks[index]}, "
            f"{described[index]}" for index in misplaced[:3]))
    assert not bench.model_false_starts, f"{label}: the model saw a false start"
    dut._log.info("%s: %d frames as sent and as the model; frames behind placed (ticks from "
                  "their own start edge): %s", label, len(sent), dict(sorted(shifts.items())))


@only("t3_sweep_os16", timeout_time=400, timeout_unit="ms")
async def t3_stop_behind_115200_os16(dut):
    """T3 on the stop samples at 16x, 115,200 baud (P = 27.127), the next
    frame right behind with a pulse of its own (t3_stop_behind)."""
    await t3_stop_behind(dut, "115200", t3_lengths("115200"), 1,
                         "channel-rx-t3-behind-115200-os16")


@only("t3_sweep_os16", timeout_time=200, timeout_unit="ms")
async def t3_stop_behind_fast_os16(dut):
    """T3 on the stop samples at 16x, tick period 3.3 clocks, the next frame
    right behind with a pulse of its own, 10 times over."""
    await t3_stop_behind(dut, "fast", t3_lengths("fast"), 10, "channel-rx-t3-behind-fast-os16")


@only(*T3_OS8_PARTS, timeout_time=300, timeout_unit="ms")
async def t3_stop_behind_115200_os8(dut):
    """T3 on the stop samples at 8x, 115,200 baud (P = 54.254), the next
    frame right behind with a pulse of its own; the variants _a to _d as for
    t3_stop_sweep_115200_os8."""
    part = T3_OS8_PARTS.index(VARIANT)
    await t3_stop_behind(dut, "115200", t3_lengths("115200", part, len(T3_OS8_PARTS)), 1,
                         f"channel-rx-t3-behind-115200-os8-part-{part}")


@only("t3_sweep_os8_a", timeout_time=200, timeout_unit="ms")
async def t3_stop_behind_fast_os8(dut):
    """T3 on the stop samples at 8x, tick period 3.3 clocks, the next frame
    right behind with a pulse of its own, 20 times over."""
    await t3_stop_behind(dut, "fast", t3_lengths("fast"), 20, "channel-rx-t3-behind-fast-os8")


# ------------------- T3 at 8x, a high pulse early in the start bit (spec 4.3, 4.4)
# The tick phase of a start edge: the clocks from the last tick at or before
# the cycle in which the synchronized line shows the edge to that cycle (0:
# that tick samples the start bit), 0 .. ceil(P) - 1. The pulse starts 0 ..
# ceil(3P) - 1 clocks after that cycle, on every clock of the start bit's
# first three tick periods; at 0 it begins with the edge, which the line then
# shows when the pulse ends. A pulse of up to ceil(2P) clock samples reaches
# three tick samples only from the first's clock to the third's. The frames
# come first with T3_START_GAP_BITS bit times of idle line before each, then
# back to back: each start edge where the stop bit before it ends, in runs
# behind a clean frame sent after the idle gap, each frame with a
# combination of the tick phase the run brings it to.
T3_START_GAP_BITS = 2
# Sender start edges, in ns after a rising edge: clear of the clock edges and
# of the pulses' changes in mid-cycle.
T3_EDGE_NS = tuple(range(1, 9)) + tuple(range(12, 20))
# How far the search for a start edge at a given place goes, in cycles.
T3_SCAN_CYCLES = 10_000


def t3_place(grid, cycle, pattern=0):
    """Where a start edge that the synchronized line shows from ``cycle`` on
    lies against the ticks: its tick phase; with ``pattern`` > 0, together
    with the clocks from ``cycle`` to each of the next ``pattern`` ticks (its
    place in the accumulator's tick pattern)."""
    phase = cycle - grid.before(cycle + 1, 1)
    if not pattern:
        return phase
    return phase, tuple(tick - cycle for tick in grid.at_or_after(cycle, pattern))


def t3_cycle_at(grid, cycle, place, pattern=0):
    """The first cycle from ``cycle`` on at ``place`` (t3_place)."""
    for candidate in range(cycle, cycle + T3_SCAN_CYCLES):
        if t3_place(grid, candidate, pattern) == place:
            return candidate
    raise AssertionError(f"no start edge at {place} from cycle {cycle} on")


def t3_time_for(bench, cycle, ns):
    """A moment for a change on rx_i that the synchronized line shows from
    ``cycle`` on: ``ns`` (T3_EDGE_NS) after the rising edge before the one
    that samples it."""
    assert ns in T3_EDGE_NS, ns
    return bench.edge0_ps + (cycle - 2) * PERIOD_PS + ns * 1000


def t3_spans(starts, period):
    """The cycles from which the records of each frame sent are counted: a
    record becomes valid at its frame's end, which may come a few ticks
    after the start edge of a frame right behind, so from mid-frame."""
    return [edge + 5 * OS * period for edge in starts]


def t3_list(values):
    """A short text for a list of integers: a range when consecutive."""
    values = list(values)
    if len(values) > 2 and values == list(range(values[0], values[-1] + 1)):
        return f"{values[0]}..{values[-1]}"
    return "/".join(map(str, values))


def t3_short_exact(grid, sync_edges, first, length):
    """Whether a frame's start bit holds OS - 1 tick samples (the ticks in
    the cycles in which the synchronized line shows it) and a pulse of
    ``length`` clock samples from cycle ``first`` covers exactly its third
    to fifth, from the third's clock to the fifth's: at 8x the filter does
    not flip before data bit 0, and with data bit 0 high the frame gets no
    start, the start bit that spec 4.3's margins leave outside them."""
    samples = t3_bit_samples(grid, sync_edges, 0)
    return (len(samples) == OS - 1 and samples[2] == first and
            samples[4] == first + length - 1)


def t3_short_place(grid, cycle, clocks):
    """For a start edge that the synchronized line shows from ``cycle`` on,
    its start bit ``clocks`` long: ("short", its place in the tick pattern
    with OS ticks) if the start bit holds OS - 1 tick samples, else None."""
    place = t3_place(grid, cycle, OS)
    return ("short", place) if sum(ticks < clocks for ticks in place[1]) == OS - 1 else None


def t3_short_time(bench, grid, earliest, place, bit_ps, rng):
    """The time of a start edge from cycle ``earliest`` on at ``place``
    (t3_short_place): in the first cycle at that place in the tick pattern
    for which one of T3_EDGE_NS (tried in random order) gives a start bit of
    OS - 1 tick samples."""
    edge = earliest
    while True:
        edge = t3_cycle_at(grid, edge, place[1], OS)
        for ns in rng.sample(T3_EDGE_NS, len(T3_EDGE_NS)):
            start_ps = t3_time_for(bench, edge, ns)
            sync_edges = t3_edges(bench, start_ps, bit_ps, 1)[1]
            if t3_short_place(grid, edge, sync_edges[1] - sync_edges[0]) == place:
                return start_ps
        edge += 1


async def t3_start_sweep(dut, tick, lengths, phases, seed, pattern=0, rotate=False,
                         max_run=None, short_start=False):
    """8N1 frames at the nominal rate (tick period ``tick`` clocks), one per
    combination of start-edge tick phase (``phases``), pulse start offset
    (every clock of the start bit's first three tick periods) and pulse
    length (``lengths``, clock samples up to ceil(2P)), each with that one
    high pulse in its start bit: first each after an idle gap, then each
    right behind the frame before it (T3_START_GAP_BITS). With ``pattern``
    the edge takes every place in the tick pattern (t3_place with that many
    ticks) in place of ``phases``; with ``rotate`` each pair of offset and
    length comes at one of ``phases``, in turn by offset and length. Data
    random, data bit 0 alternately 1 and 0 (each combination once with
    each, over the two passes), so that a frame started late or falsely
    reads it. With ``max_run`` a run holds at most that many frames with a
    pulse and ends with a clean frame right behind the last of them; the
    next run comes after the idle gap. With ``short_start`` also, at every
    place in the tick pattern (t3_place with OS ticks) whose start bit holds
    OS - 1 tick samples (t3_short_place), a pulse on each three consecutive
    of its first five that span under two ticks, from the first's clock to
    the third's, in both passes. The framing and break triggers are on.
    Each frame gives one record, with its data, no parity error, framing
    error or break and no trigger; every frame and hit is as the model
    gives it."""
    rng = random.Random(seed)
    bench, grid, period, bit_ps = await t3_channel(dut, t3_increment(tick), trig_framing_en=1,
                                                   trig_break_en=1)
    limit = math.ceil(2 * period)
    gap = math.ceil(T3_START_GAP_BITS * OS * period)
    offsets = range(math.ceil(3 * period))
    await bench.off_edge()
    earliest = bench.cycle_now() + gap
    if pattern:
        phases = sorted({t3_place(grid, cycle, pattern)
                         for cycle in range(earliest, earliest + 4 * pattern * math.ceil(period))})
    if rotate:
        combos = [(phases[(offset + k) % len(phases)], offset, length)
                  for k, length in enumerate(lengths) for offset in offsets]
    else:
        combos = [(phase, offset, length) for phase in phases for offset in offsets
                  for length in lengths]
    shorts = []
    if short_start:
        shorts = sorted({place for place in (t3_short_place(grid, cycle, math.floor(OS * period))
                                             for cycle in range(earliest,
                                                                earliest + T3_SCAN_CYCLES))
                         if place})
        combos += [(place, place[1][1][k], place[1][1][k + 2] - place[1][1][k] + 1)
                   for place in shorts for k in range(3)
                   if place[1][1][k + 2] - place[1][1][k] < limit]
    short_combos = sum(place in shorts for place, _, _ in combos)

    def places_at(start_ps):
        """The places of a start edge sent at start_ps: with short_start, its
        place as t3_short_place gives (if any) first."""
        sync_edges = t3_edges(bench, start_ps, bit_ps, 1)[1]
        places = [t3_place(grid, sync_edges[0], pattern)]
        if short_start:
            places[:0] = [place for place in [t3_short_place(grid, sync_edges[0], sync_edges[1] -
                                                             sync_edges[0])] if place]
        return places

    sent, starts, described = [], [], []
    covered_by = {}             # the tick samples a pulse covers (0: the edge's first) -> pulses
    short_exact = {}            # pass -> frames as t3_short_exact gives
    short_frames = set()        # their indices among the frames sent

    async def send_frame(start_ps, index, behind, role=None):
        """One frame from start_ps with the pulse of combination ``index``
        (None: none), its pass named ``role`` if given; returns its bit
        edges and their synchronized cycles."""
        edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, 10)
        edge = sync_edges[0]
        data = rng.getrandbits(8)
        pulses, covered = [], ()
        if index is not None:
            place, offset, length = combos[index]
            assert place in places_at(start_ps), (index, edge, combos[index])
            data = data & 0xFE | (index + behind) % 2
            first = edge + offset
            ticks = grid.at_or_after(edge, 8)
            covered = tuple(k for k, cycle in enumerate(ticks) if first <= cycle < first + length)
            # Under two ticks: three tick samples only from the first's clock to the third's.
            assert len(covered) < 3 or (len(covered) == 3 and ticks[covered[0]] == first and
                                        ticks[covered[2]] == first + length - 1), \
                (combos[index], ticks, covered)
            assert first + length + 1 <= sync_edges[1], (combos[index], sync_edges[:2])
            pulses.append((first, length))
            covered_by[covered] = covered_by.get(covered, 0) + 1
            if t3_short_exact(grid, sync_edges, first, length):
                key = role or ("gap", "behind")[behind]
                short_exact[key] = short_exact.get(key, 0) + 1
                short_frames.add(len(sent))
        await t3_drive(bench, zip(edge_times, t3_bits(data)), pulses)
        sent.append(data)
        starts.append(edge)
        described.append((role or ("gap", "behind")[behind],
                          None if index is None else combos[index], covered, pulses))
        return edge_times, sync_edges

    for index, (place, _, _) in enumerate(combos):
        if place in shorts:
            start_ps = t3_short_time(bench, grid, earliest, place, bit_ps, rng)
        else:
            edge = t3_cycle_at(grid, earliest, place, pattern)
            start_ps = t3_time_for(bench, edge, rng.choice(T3_EDGE_NS))
        _, sync_edges = await send_frame(start_ps, index, 0)
        earliest = sync_edges[10] + gap
    left = {}
    for index, (place, _, _) in enumerate(combos):
        left.setdefault(place, []).append(index)
    runs, run_length, longest, start_ps = 0, 0, 0, None

    async def end_run():
        """With max_run: the clean frame right behind a run's last frame."""
        nonlocal earliest
        if max_run is not None and run_length:
            _, sync_edges = await send_frame(start_ps, None, 1, "run end")
            earliest = sync_edges[10] + gap

    while any(left.values()):
        if start_ps is not None:
            place = next((place for place in places_at(start_ps) if left.get(place)), None)
            if place is not None and (max_run is None or run_length < max_run):
                edge_times, sync_edges = await send_frame(start_ps, left[place].pop(0), 1)
                start_ps, earliest = edge_times[10], sync_edges[10] + gap
                run_length += 1
                longest = max(longest, run_length)
                continue
            await end_run()
        # A new run: a clean frame after the idle gap, at the first cycle
        # from which the frame right behind it comes at a place with
        # combinations left.
        for edge in range(earliest, earliest + T3_SCAN_CYCLES):
            lead_ps = t3_time_for(bench, edge, rng.choice(T3_EDGE_NS))
            behind_ps = t3_edges(bench, lead_ps, bit_ps, 10)[0][10]
            if any(left.get(place) for place in places_at(behind_ps)):
                break
        else:
            raise AssertionError(f"no run from cycle {earliest} to the places left "
                                 f"{[place for place in left if left[place]]}")
        edge_times, _ = await send_frame(lead_ps, None, 1)
        start_ps, run_length = edge_times[10], 0
        runs += 1
    await end_run()
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, t3_spans(starts, period))
    wrong = t3_not_as_sent(received, sent)
    wrong_by = {}
    for index in wrong:
        key = (described[index][0], described[index][2])
        wrong_by[key] = wrong_by.get(key, 0) + 1
    # A frame lost to a false start can take the next one with it.
    leading = [index for index in wrong if index - 1 not in wrong]
    label = f"T3 start-bit pulse {OS}x, P {period:.3f}"
    run_text = "each behind a clean frame"
    if max_run is not None:
        label += f", runs of up to {max_run}"
        run_text += (f", of at most {max_run} frames with a pulse (longest {longest}), each "
                     f"ended by a clean frame right behind its last")
    if pattern:
        where = (f"{len(phases)} places of the start edge in the tick pattern (tick phases "
                 f"{t3_list(sorted({place[0] for place in phases}))})")
    else:
        where = f"tick phases {t3_list(phases)} of 0..{math.ceil(period) - 1}"
    dut._log.info("%s: %d combinations of %s%s, pulse start offset 0..%d clocks and pulse "
                  "length %s clock samples (ceil(2P) = %d); %d frames, each combination once "
                  "after an idle gap of %d bit times and once right behind the frame before it "
                  "(%d runs, %s); pulses by the tick samples they cover "
                  "(0: the edge's first): %s; %d records, %d frames not as sent (%d of them "
                  "right after one), by (pass, tick samples covered): %s", label,
                  len(combos) - short_combos, where,
                  ", each offset and length at one of them in turn" if rotate else "",
                  len(offsets) - 1, t3_list(lengths), limit, len(sent), T3_START_GAP_BITS, runs,
                  run_text, dict(sorted(covered_by.items())), len(bench.frames), len(wrong),
                  len(wrong) - len(leading), dict(sorted(wrong_by.items())))
    if short_start:
        dut._log.info("%s: %d places in the tick pattern with a start bit of %d tick samples "
                      "(tick phase, clocks to its %d ticks from the edge on): %s; %d "
                      "combinations there, a pulse on three of its first five tick samples",
                      label, len(shorts), OS - 1, OS, [place[1] for place in shorts],
                      short_combos)
    # The frames not as sent in runs that begin with such a frame: the
    # start bit that spec 4.3's margins leave outside them.
    after_short, wrong_set = set(), set(wrong)
    for index in (first for first in leading if first in short_frames):
        while index in wrong_set:
            after_short.add(index)
            index += 1
    dut._log.info("%s: %d frames with a start bit of %d tick samples and a pulse from the "
                  "clock of its third to that of its fifth, by pass: %s; %d of them not as "
                  "sent (%d with data bit 0 high); %d of the %d frames not as sent in runs "
                  "that begin with one of them", label, sum(short_exact.values()), OS - 1,
                  dict(sorted(short_exact.items())), len(short_frames & wrong_set),
                  sum(sent[index] & 1 for index in short_frames & wrong_set),
                  len(after_short), len(wrong))
    for index in leading[:6]:
        near = [(cycle, f"{frame.data:#04x}", frame.ts) for cycle, frame in bench.frames
                if starts[index] <= cycle < (starts + [math.inf] * 2)[index + 2]]
        dut._log.warning("%s: frame %d (%s, combination (tick phase, offset, length) %s, tick "
                         "samples covered %s, pulse (first cycle, clock samples) %s), sync_i "
                         "start edge in cycle %d, sent %#04x; records (valid from cycle, data, "
                         "ts) up to the next frame's end: %s", label, index,
                         described[index][0], described[index][1], described[index][2],
                         described[index][3], starts[index], sent[index], near)
    assert lengths[-1] <= limit, f"{label}: lengths beyond ceil(2P)"
    # The design against the model first, so that frames not as sent are
    # the model's as well.
    bench.check(label)
    assert len(bench.frames) == len(sent), \
        f"{label}: {len(bench.frames)} records for {len(sent)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {leading[:6]}"
    dut._log.info("%s: %d frames as sent and as the model (%d false starts in the model)",
                  label, len(sent), len(bench.model_false_starts))


# The start-bit sweeps in five variants: _a at 3.3 and 4.29 clocks, _b and _c
# at 9.44 (tick phases 0..4 and 5..9), _d at 115,200 baud (P = 54.254) with a
# subset of lengths and tick phases, _e at 8.020.
T3_START_PARTS = ("t3_start_os8_b", "t3_start_os8_c")
# At 3.3 clocks the ticks repeat every ten (33 clocks): every place of the
# edge in that pattern.
T3_START_PATTERN_TICKS = 10
# At 115,200 baud: the lengths floor(2P) - 1, floor(2P) and ceil(2P), the
# pulses that cover two or three tick samples wherever they start, each
# offset and length at one of the tick phases 0, 1, P/2, ceil(P) - 2 and
# ceil(P) - 1 in turn.
T3_START_115200_LENGTHS = (107, 108, 109)
T3_START_115200_PHASES = (0, 1, 27, 53, 54)


@only("t3_start_os8_a", timeout_time=400, timeout_unit="ms")
async def t3_start_sweep_3p3_os8(dut):
    """cp_rx_edge_tick_high: T3 at 8x, tick period 3.3 clocks (ACC_W 32): a
    high pulse of 1..7 clock samples in the start bit at every offset 0..9,
    the start edge at every place in the tick pattern of ten ticks (33, at
    tick phases 0..3) (t3_start_sweep)."""
    await t3_start_sweep(dut, 3.3, t3_lengths(3.3), None, "channel-rx-t3-start-3p3-os8",
                         pattern=T3_START_PATTERN_TICKS)


@only("t3_start_os8_a", timeout_time=400, timeout_unit="ms")
async def t3_start_sweep_4p29_os8(dut):
    """cp_rx_edge_tick_high: T3 at 8x, tick period 4.29 clocks: pulses of
    1..9 clock samples at every offset 0..12 and tick phase 0..4
    (t3_start_sweep)."""
    await t3_start_sweep(dut, 4.29, t3_lengths(4.29), range(5), "channel-rx-t3-start-4p29-os8")


@only(*T3_START_PARTS, timeout_time=2000, timeout_unit="ms")
async def t3_start_sweep_9p44_os8(dut):
    """cp_rx_edge_tick_high: T3 at 8x, tick period 9.44 clocks: pulses of
    1..19 clock samples at every offset 0..28 and tick phase 0..9, the
    variants _b and _c taking the tick phases 0..4 and 5..9
    (t3_start_sweep)."""
    part = T3_START_PARTS.index(VARIANT)
    await t3_start_sweep(dut, 9.44, t3_lengths(9.44), range(5 * part, 5 * part + 5),
                         f"channel-rx-t3-start-9p44-os8-part-{part}")


@only("t3_start_os8_d", timeout_time=2000, timeout_unit="ms")
async def t3_start_sweep_115200_os8(dut):
    """cp_rx_edge_tick_high: T3 at 8x, 115,200 baud (P = 54.254): pulses of
    the lengths T3_START_115200_LENGTHS at every offset 0..162, each at one
    of the tick phases T3_START_115200_PHASES in turn (t3_start_sweep)."""
    await t3_start_sweep(dut, "115200", T3_START_115200_LENGTHS, T3_START_115200_PHASES,
                         "channel-rx-t3-start-115200-os8", rotate=True)


@only("t3_start_os8_e", timeout_time=2000, timeout_unit="ms")
async def t3_start_sweep_8p02_os8(dut):
    """cp_rx_edge_tick_high: T3 at 8x, tick period 8.020 clocks (baud_inc
    535,532,082): pulses of 1..17 clock samples at every offset 0..24 and
    tick phase 0..8 (t3_start_sweep)."""
    await t3_start_sweep(dut, 8.02, t3_lengths(8.02), range(9), "channel-rx-t3-start-8p02-os8")


@only("t3_start_os8_e", timeout_time=400, timeout_unit="ms")
async def t3_start_sweep_8p02_short_os8(dut):
    """T3 at 8x, tick period 8.020 clocks: at every place in the tick
    pattern whose start bit holds seven tick samples a pulse on each three
    consecutive of its first five, from the first's clock to the third's
    (t3_start_sweep with short_start and no tick phase of its own), among
    them the start bit that spec 4.3's margins leave outside them (the
    pulse on its third to fifth, data bit 0 high: the frame gets no
    start)."""
    await t3_start_sweep(dut, 8.02, t3_lengths(8.02), (), "channel-rx-t3-start-8p02-short-os8",
                         short_start=True)


# The same sweeps with the frames right behind one another in runs of at
# most T3_START_MAX_RUN behind their clean lead frame, each run ended by a
# clean frame right behind its last, which must be received as sent too: a
# frame with a pulse costs the frame behind it nothing. In the long runs
# above, a frame with a pulse has another such frame or an idle gap behind
# it. _a at 4.29 clocks, _b at 9.44 (tick phases 0..4), _c at 115,200 baud.
T3_START_MAX_RUN = 5


@only("t3_start_runs_os8_a", timeout_time=400, timeout_unit="ms")
async def t3_start_runs_4p29_os8(dut):
    """cp_rx_edge_tick_high: t3_start_sweep_4p29_os8's combinations, the
    frames behind one another in runs of at most T3_START_MAX_RUN
    (t3_start_sweep)."""
    await t3_start_sweep(dut, 4.29, t3_lengths(4.29), range(5),
                         "channel-rx-t3-start-runs-4p29-os8", max_run=T3_START_MAX_RUN)


@only("t3_start_runs_os8_b", timeout_time=2000, timeout_unit="ms")
async def t3_start_runs_9p44_os8(dut):
    """cp_rx_edge_tick_high: t3_start_sweep_9p44_os8's combinations at tick
    phases 0..4, the frames behind one another in runs of at most
    T3_START_MAX_RUN (t3_start_sweep)."""
    await t3_start_sweep(dut, 9.44, t3_lengths(9.44), range(5),
                         "channel-rx-t3-start-runs-9p44-os8", max_run=T3_START_MAX_RUN)


@only("t3_start_runs_os8_c", timeout_time=2000, timeout_unit="ms")
async def t3_start_runs_115200_os8(dut):
    """cp_rx_edge_tick_high: t3_start_sweep_115200_os8's combinations, the
    frames behind one another in runs of at most T3_START_MAX_RUN
    (t3_start_sweep)."""
    await t3_start_sweep(dut, "115200", T3_START_115200_LENGTHS, T3_START_115200_PHASES,
                         "channel-rx-t3-start-runs-115200-os8", rotate=True,
                         max_run=T3_START_MAX_RUN)


# ------ T3 at 8x, a low pulse on a last stop bit after a 0 bit (spec 4.2, 4.3, 4.4)
# The frame's last stop bit follows a 0 (data bit 7 in 8N1, the parity bit
# in 8E1 and 8O1) and holds seven or eight tick samples (the ticks in the
# cycles in which the synchronized line shows it); a low pulse covers exactly
# three consecutive ones of them, from the first's clock to the third's, where
# those span floor(2P) clocks, one clean clock before the stop bit ends. The
# next frame comes right behind it, its start edge where the stop bit ends.
# Each pair after T3_START_GAP_BITS bit times of idle line, for every
# start-edge tick phase of the sweep, stop bit of seven and of eight tick
# samples and first tick sample of the pulse, at the first start edge from
# there at that phase (within T3_SET_SCAN_TICKS) whose stop bit fits; a stop
# bit and first tick sample that no phase of the sweep reached, at the first
# start edge at any phase (within T3_SCAN_CYCLES). Every pair of tick sample
# count and first tick sample that the tick pattern allows is covered: a
# stop bit of that many tick samples whose three from that one on span
# floor(2P) clocks, the third two clocks or more before the bit ends.
T3_SET_PARITIES = (PAR_NONE, PAR_EVEN, PAR_ODD)
T3_SET_SCAN_TICKS = 120
# At 115,200 baud, the tick phases 0, 3, P/2 and ceil(P) - 1.
T3_SET_115200_PHASES = (0, 3, 27, 54)


def t3_bit_samples(grid, sync_edges, position):
    """The tick samples of bit ``position``: the ticks in the cycles in which
    the synchronized line shows it."""
    return [cycle for cycle in grid.at_or_after(sync_edges[position], OS + 2)
            if cycle < sync_edges[position + 1]]


def t3_stop_fits(samples, count, first_index, span, end):
    """Whether the tick samples of a stop bit ending before cycle ``end`` are
    ``count`` and three from ``first_index`` on span ``span`` clocks, the
    last two clocks before the end."""
    three = samples[first_index:first_index + 3]
    return len(samples) == count and three[2] - three[0] == span and three[2] + 2 <= end


def t3_stop_allowed(grid, cycle, period, span):
    """The (tick samples, first covered) that the tick pattern allows for a
    stop bit (of floor(8P) or ceil(8P) clocks on the synchronized line) in
    the cycles from ``cycle`` on, up to T3_SCAN_CYCLES."""
    allowed = set()
    for start in range(cycle, cycle + T3_SCAN_CYCLES):
        for clocks in {math.floor(OS * period), math.ceil(OS * period)}:
            samples = [tick for tick in grid.at_or_after(start, OS + 2) if tick < start + clocks]
            allowed |= {(count, first) for count in (OS - 1, OS) for first in range(count - 2)
                        if t3_stop_fits(samples, count, first, span, start + clocks)}
    return allowed


def t3_tail(data, parity):
    """The parity bit (if any) and the stop bit of an 8-bit frame."""
    return ([parity_of(data, parity)] if parity != PAR_NONE else []) + [1]


async def t3_stop_set_sweep(dut, tick, phases, seed):
    """8N1, 8E1 and 8O1 pairs of frames at the nominal rate (tick period
    ``tick`` clocks): the first with its bit before the stop bit 0 (data
    random otherwise) and a low pulse on three tick samples of its stop
    bit, the second (random data) right behind it. The parity, framing and
    break triggers are on. Each frame gives one record, with its data, no
    parity error, framing error or break and no trigger; every frame and
    hit is as the model gives it; every three consecutive tick samples of a
    stop bit of seven and of eight that the tick pattern allows are covered
    in each format."""
    rng = random.Random(seed)
    increment = t3_increment(tick)
    triggers = dict(trig_parity_en=1, trig_framing_en=1, trig_break_en=1)
    bench, grid, period, bit_ps = await t3_channel(dut, increment, **triggers)
    span = math.floor(2 * period)
    gap = math.ceil(T3_START_GAP_BITS * OS * period)
    sent, starts, described = [], [], []
    by_place = {}               # (format, tick samples of the stop bit, first covered) -> pairs
    unplaced = extra = 0
    await bench.off_edge()
    earliest = bench.cycle_now() + gap
    allowed = t3_stop_allowed(grid, earliest, period, span)
    for parity in T3_SET_PARITIES:
        name = "8" + "NEO"[parity] + "1"
        if parity != PAR_NONE:
            await Timer(int(3 * bit_ps), unit="ps")
            await bench.apply(cfg_for(baud_inc=increment, parity=parity, **triggers))
            earliest = bench.cycle_now() + gap
        width = 10 + (parity != PAR_NONE)
        targets = [(phase, count, first_index) for phase in phases for count in (OS - 1, OS)
                   for first_index in range(count - 2)]
        targets += [(None, count, first_index) for count in (OS - 1, OS)
                    for first_index in range(count - 2)]
        for phase, count, first_index in targets:
            if phase is None and (name, count, first_index) in by_place:
                continue
            edge = earliest
            horizon = T3_SCAN_CYCLES if phase is None else T3_SET_SCAN_TICKS * math.ceil(period)
            while edge < earliest + horizon:
                if phase is not None:
                    edge = t3_cycle_at(grid, edge, phase)
                start_ps = t3_time_for(bench, edge, rng.choice(T3_EDGE_NS))
                edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, width)
                samples = t3_bit_samples(grid, sync_edges, width - 1)
                if t3_stop_fits(samples, count, first_index, span, sync_edges[width]):
                    break
                edge += 1
            else:
                if phase is not None:
                    unplaced += 1
                continue
            data = rng.getrandbits(8)
            while t3_bits(data, t3_tail(data, parity))[width - 2]:
                data = rng.getrandbits(8)
            behind = rng.getrandbits(8)
            behind_times, behind_sync = t3_edges(bench, edge_times[width], bit_ps, width)
            pulse = (samples[first_index], span + 1)
            levels = list(zip(edge_times, t3_bits(data, t3_tail(data, parity))))
            levels += list(zip(behind_times, t3_bits(behind, t3_tail(behind, parity))))
            await t3_drive(bench, levels, [pulse])
            key = (name, count, first_index)
            by_place[key] = by_place.get(key, 0) + 1
            extra += phase is None
            sent += [data, behind]
            starts += [sync_edges[0], behind_sync[0]]
            described += [(name, count, first_index, t3_place(grid, sync_edges[0]), pulse),
                          (name, "behind", behind_sync[0])]
            earliest = behind_sync[width] + gap
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, t3_spans(starts, period))
    wrong = t3_not_as_sent(received, sent)
    wrong_by = {}
    for index in wrong:
        first = described[index - index % 2]
        key = (first[0], first[1], first[2], "first" if index % 2 == 0 else "behind")
        wrong_by[key] = wrong_by.get(key, 0) + 1
    leading = [index for index in wrong if index - 1 not in wrong]
    label = f"T3 stop-bit pulse, next frame behind, {OS}x, P {period:.3f}"
    dut._log.info("%s: pulses of %d clock samples (floor(2P) + 1) on three tick samples of a "
                  "last stop bit after a 0 bit, start edges at tick phases %s of 0..%d: %d pairs "
                  "(%d frames), %d of them at another tick phase for a stop bit no phase of "
                  "the sweep reached, %d (tick phase, stop tick samples, first covered) not "
                  "placed; the tick pattern allows (stop tick samples, first covered) %s; pairs "
                  "by (format, tick samples of the stop bit, first covered): %s; %d records, %d "
                  "frames not as sent (%d of them right after one), by (format, stop tick "
                  "samples, first covered, frame of the pair): %s", label, span + 1,
                  t3_list(phases), math.ceil(period) - 1, len(sent) // 2, len(sent), extra,
                  unplaced, sorted(allowed), dict(sorted(by_place.items())), len(bench.frames),
                  len(wrong), len(wrong) - len(leading), dict(sorted(wrong_by.items())))
    for index in leading[:6]:
        near = [(cycle, f"{frame.data:#04x}", frame.ts) for cycle, frame in bench.frames
                if starts[index] <= cycle < (starts + [math.inf] * 2)[index + 2]]
        dut._log.warning("%s: frame %d %s, sync_i start edge in cycle %d, sent %#04x; records "
                         "(valid from cycle, data, ts) up to the next frame's end: %s; the "
                         "pair's first frame: %s", label, index, described[index], starts[index],
                         sent[index], near, described[index - index % 2])
    missing = [(name, count, first) for name in ("8N1", "8E1", "8O1")
               for count, first in sorted(allowed) if (name, count, first) not in by_place]
    assert not missing, f"{label}: never placed: {missing}"
    assert {count for count, _ in allowed} == {OS - 1, OS}, \
        f"{label}: stop bits of {sorted({count for count, _ in allowed})} tick samples only"
    assert len(bench.frames) == len(sent), \
        f"{label}: {len(bench.frames)} records for {len(sent)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {leading[:6]}"
    bench.check(label)
    sets = {}
    for cycle in bench.model_set_cycles:
        first = described[2 * (bisect.bisect_right(starts, cycle) - 1 >> 1)]
        sets[first[:3]] = sets.get(first[:3], 0) + 1
    dut._log.info("%s: %d frames as sent and as the model; %d frame completions set the filter "
                  "(the model's set cycles), by (format, stop tick samples, first covered): %s",
                  label, len(sent), len(bench.model_set_cycles), dict(sorted(sets.items())))


@only("t3_stop_set_os8", timeout_time=200, timeout_unit="ms")
async def t3_stop_set_sweep_3p3_os8(dut):
    """cp_rx_stop_set: T3 at 8x, tick period 3.3 clocks: a low pulse on every
    three consecutive tick samples of a last stop bit of seven and of eight
    after a 0 bit that the tick pattern allows, the next frame right behind,
    at tick phases 0..3 (t3_stop_set_sweep)."""
    await t3_stop_set_sweep(dut, 3.3, range(4), "channel-rx-t3-stop-set-3p3-os8")


@only("t3_stop_set_os8", timeout_time=200, timeout_unit="ms")
async def t3_stop_set_sweep_8p02_os8(dut):
    """cp_rx_stop_set: T3 at 8x, tick period 8.020 clocks: as at 3.3, at
    tick phases 0..8."""
    await t3_stop_set_sweep(dut, 8.02, range(9), "channel-rx-t3-stop-set-8p02-os8")


@only("t3_stop_set_os8", timeout_time=200, timeout_unit="ms")
async def t3_stop_set_sweep_9p44_os8(dut):
    """cp_rx_stop_set: T3 at 8x, tick period 9.44 clocks: as at 3.3, at tick
    phases 0..9."""
    await t3_stop_set_sweep(dut, 9.44, range(10), "channel-rx-t3-stop-set-9p44-os8")


@only("t3_stop_set_os8", timeout_time=400, timeout_unit="ms")
async def t3_stop_set_sweep_115200_os8(dut):
    """cp_rx_stop_set: T3 at 8x, 115,200 baud (P = 54.254): as at 3.3, at
    the tick phases T3_SET_115200_PHASES."""
    await t3_stop_set_sweep(dut, "115200", T3_SET_115200_PHASES,
                            "channel-rx-t3-stop-set-115200-os8")


# -------- T3 at 8x, a start bit of seven tick samples (spec 4.3 "Long start", 4.6)
# Where the tick period is not a whole number of clocks a start bit can hold
# seven tick samples (t3_short_place; its edge comes in the cycle after a
# tick). A high pulse under two ticks on exactly its third to fifth leaves
# two low tick samples either side of it, so the filter never passes the
# start bit; the receiver starts such a frame from the low run that lasted
# two tick periods (spec 4.3, "Long start"). The sweep puts, in every start
# bit of seven tick samples that the tick pattern allows, one high pulse of
# every length 1..ceil(2P) on each three consecutive of its tick samples
# (first to third, .., fifth to seventh): from the clock of the first, and
# ending on the clock of the third, so that it covers all three where its
# length reaches from the one to the other (at floor(2P) + 1 clock samples
# on three ticks that span floor(2P) clocks). Each pulse comes with data bit
# 0 high and with it low, once after an idle gap of T3_START_GAP_BITS bit
# times with a clean frame right behind it, and once right behind a clean
# frame sent after the idle gap, with a clean frame right behind it again.
T3_SEVEN_WINDOWS = 5
T3_SEVEN_ANCHORS = ("first", "third")


def t3_seven_places(grid, earliest, period):
    """The places in the tick pattern (t3_short_place) of the start edges
    from cycle ``earliest`` on, up to T3_SCAN_CYCLES, whose start bit holds
    OS - 1 tick samples."""
    return sorted({place for place in (t3_short_place(grid, cycle, math.floor(OS * period))
                                       for cycle in range(earliest, earliest + T3_SCAN_CYCLES))
                   if place})


def t3_seven_combos(places, limit):
    """(place, first tick sample of the three, anchor, offset from the edge's
    cycle, clock samples) of the seven-sample sweep, a pulse that two
    windows or anchors give alike once."""
    combos, seen = [], set()
    for place in places:
        ticks = place[1][1]
        for window in range(T3_SEVEN_WINDOWS):
            for length in range(1, limit + 1):
                for anchor in T3_SEVEN_ANCHORS:
                    offset = ticks[window] if anchor == "first" else ticks[window + 2] - length + 1
                    if (place, offset, length) not in seen:
                        seen.add((place, offset, length))
                        combos.append((place, window, anchor, offset, length))
    return combos


def t3_lead_time(bench, grid, earliest, place, bit_ps, rng):
    """The start time of a clean 8N1 frame whose synchronized start edge
    comes from cycle ``earliest`` on and whose stop bit ends where a start
    edge at ``place`` (t3_short_place) begins: the first such edge in the
    tick pattern for which one of T3_EDGE_NS (tried in random order) gives
    that start bit of OS - 1 tick samples."""
    edge = earliest + math.ceil(10 * bit_ps / PERIOD_PS)
    while True:
        edge = t3_cycle_at(grid, edge, place[1], OS)
        for ns in rng.sample(T3_EDGE_NS, len(T3_EDGE_NS)):
            lead_ps = t3_off_clock(bench, t3_time_for(bench, edge, ns) - 10 * bit_ps)
            behind_ps = t3_edges(bench, lead_ps, bit_ps, 10)[0][10]
            lead_sync, behind_sync = (t3_edges(bench, start, bit_ps, 1)[1]
                                      for start in (lead_ps, behind_ps))
            if (lead_sync[0] >= earliest and behind_sync[0] == edge and
                    t3_short_place(grid, edge, behind_sync[1] - behind_sync[0]) == place):
                return lead_ps
        edge += 1


def t3_run_is_long(increment, first, last):
    """Spec 4.6: whether a low run of the synchronized line from cycle
    ``first`` to cycle ``last`` has lasted two tick periods in ``last``."""
    return (last - first) * increment >= 1 << (ACC_W_PARAM + 1)


def t3_record_fields(frame):
    """A record's data, parity error, framing error, break, trigger, gap and
    timestamp."""
    return (frame.data, frame.parity_err, frame.framing_err, frame.brk, frame.trigger,
            frame.gap, frame.ts)


async def t3_seven_channel(dut, tick):
    """The channel of the seven-sample sweeps (t3_seven_sweep,
    t3_seven_stop_sweep): 8N1 at the nominal rate, tick period ``tick``
    clocks, idle_gap 1, the framing and break triggers on. Returns (bench,
    grid, period, bit_ps, increment, limit: ceil(2P), the longest pulse;
    gap: T3_START_GAP_BITS bit times in cycles; earliest: the first cycle
    after such a gap from now, between two clock edges; the places in the
    tick pattern from there whose start bit holds seven tick samples
    (t3_seven_places); the sweep's combinations at them (t3_seven_combos))."""
    increment = t3_increment(tick)
    bench, grid, period, bit_ps = await t3_channel(dut, increment, trig_framing_en=1,
                                                   trig_break_en=1, idle_gap=1)
    limit = math.ceil(2 * period)
    gap = math.ceil(T3_START_GAP_BITS * OS * period)
    await bench.off_edge()
    earliest = bench.cycle_now() + gap
    places = t3_seven_places(grid, earliest, period)
    combos = t3_seven_combos(places, limit)
    return bench, grid, period, bit_ps, increment, limit, gap, earliest, places, combos


def t3_seven_pulse(grid, combo, sync_edges):
    """The high pulse of a seven-sample sweep combination ``combo`` in the
    start bit of a frame whose synchronized bit edges are ``sync_edges``
    (which must give the combination's place in the tick pattern): (its
    first cycle, the indices of the start bit's tick samples it covers),
    checked to be under two ticks and to end a clock before the start bit
    does."""
    place, _, _, offset, length = combo
    edge = sync_edges[0]
    assert t3_short_place(grid, edge, sync_edges[1] - edge) == place, (combo, edge)
    first = edge + offset
    ticks = t3_bit_samples(grid, sync_edges, 0)
    covered = tuple(k for k, cycle in enumerate(ticks) if first <= cycle < first + length)
    # Under two ticks: three tick samples only from the first's clock to the third's.
    assert len(covered) < 3 or (ticks[covered[0]] == first and
                                ticks[covered[2]] == first + length - 1), (combo, ticks)
    assert first + length + 1 <= sync_edges[1], (combo, sync_edges[:2])
    return first, covered


async def t3_seven_not_as_sent(bench, period, bit_ps, starts, expected, key):
    """Three bit times on (the last frame's record), the indices of the
    frames sent whose records (t3_received, by the spans of their start
    edges ``starts``) are not exactly the one ``expected``, and their
    count by ``key(index)``."""
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, t3_spans(starts, period))
    wrong = [index for index, got in enumerate(received)
             if [t3_record_fields(frame) for frame in got] != [expected[index]]]
    wrong_by = {}
    for index in wrong:
        wrong_by[key(index)] = wrong_by.get(key(index), 0) + 1
    return wrong, wrong_by


def t3_long_starts_by(bench):
    """The model's long starts counted by (base, the state they go to)."""
    long_by = {}
    for _, base, state in bench.model_long_starts:
        key = (base, STATE_NAMES[state])
        long_by[key] = long_by.get(key, 0) + 1
    return dict(sorted(long_by.items()))


def t3_long_alts_by(bench):
    """The model's long starts with the start edge in reserve (spec 4.3,
    "Which edge Y is") counted by outcome: "B" (re-qualified on the next
    edge), "A" (turned to the start edge, to DATA), "newest" (left to the
    next clock sample) or "dropped"."""
    alts_by = {}
    for _, _, how in bench.model_long_alts:
        alts_by[how] = alts_by.get(how, 0) + 1
    return dict(sorted(alts_by.items()))


async def t3_seven_sweep(dut, tick, seed, base_seven=False):
    """8N1 frames at the nominal rate (tick period ``tick`` clocks, idle_gap
    1, the framing and break triggers on): at every place in the tick
    pattern whose start bit holds seven tick samples, a high pulse of every
    length 1..ceil(2P) on each three consecutive of its tick samples, from
    the clock of the first and ending on the clock of the third (T3_SEVEN_*),
    with data bit 0 high and low; each after an idle gap with a clean frame
    right behind it, and each right behind a clean frame with a clean frame
    right behind it. Against the bytes sent: each frame gives one record,
    with its data, no parity error, framing error, break or trigger, the
    gap flag 1 after the idle gap and 0 for a frame right behind a frame
    (the ticks of a start bit before a flip that its pulse delays, or before
    a long start, are not idle: spec 4.3, "Idle gap"), and the timestamp of
    its own start edge (ts one more than the cycle in which the synchronized
    line first shows it, in this harness); every frame and hit also as the
    model gives it. With ``base_seven`` the tick pattern must give start bits whose low run
    before a pulse on the third to fifth tick samples is not long (spec
    4.6): behind a clean stop bit, with data bit 0 high, the run after the
    pulse starts the frame on the long start, to START placed for the
    pulse's end (lbase 2, age 7) with the start edge in reserve, and the
    re-qualification, reading data bit 0, turns it to DATA placed for the
    start edge (spec 4.3, "Which edge Y is"); the model must take at least
    one such."""
    rng = random.Random(seed)
    bench, grid, period, bit_ps, increment, limit, gap, earliest, places, combos = \
        await t3_seven_channel(dut, tick)
    expected, starts, described = [], [], []
    covered_by = {}             # (pass, tick samples covered) -> pulses
    exact, short_run = {}, {}   # pass -> pulses on exactly the third to fifth (short run before)

    async def send_frame(start_ps, role, gap_flag, combo=None, bit0=None):
        """One frame from start_ps, with the pulse of ``combo`` if given, its
        gap flag ``gap_flag``; returns its bit edges and
        their synchronized cycles."""
        edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, 10)
        edge = sync_edges[0]
        data = rng.getrandbits(8)
        pulses, covered, low_from = [], (), edge
        if combo is not None:
            length = combo[4]
            first, covered = t3_seven_pulse(grid, combo, sync_edges)
            data = data & 0xFE | bit0
            pulses.append((first, length))
            key = role.split()[0]
            covered_by[(key, covered)] = covered_by.get((key, covered), 0) + 1
            if covered == (2, 3, 4):
                exact[key] = exact.get(key, 0) + 1
                if not t3_run_is_long(increment, edge, first - 1):
                    short_run[key] = short_run.get(key, 0) + 1
            if first == edge:
                low_from = first + length     # the line shows the edge at the pulse's end
        await t3_drive(bench, zip(edge_times, t3_bits(data)), pulses)
        # ts_i holds cycle + 1 in this harness (tb_ot_channel).
        expected.append((data, 0, 0, 0, 0, gap_flag, low_from + 1))
        starts.append(edge)
        described.append((role, combo and combo[1:], covered, pulses, data & 1))
        return edge_times, sync_edges

    for combo in combos:
        for bit0 in (1, 0):
            start_ps = t3_short_time(bench, grid, earliest, combo[0], bit_ps, rng)
            edge_times, _ = await send_frame(start_ps, "gap", 1, combo, bit0)
            _, sync_edges = await send_frame(edge_times[10], "gap, frame behind", 0)
            earliest = sync_edges[10] + gap
    for combo in combos:
        for bit0 in (1, 0):
            lead_ps = t3_lead_time(bench, grid, earliest, combo[0], bit_ps, rng)
            lead_times, _ = await send_frame(lead_ps, "behind, clean frame before", 1)
            edge_times, _ = await send_frame(lead_times[10], "behind", 0, combo, bit0)
            _, sync_edges = await send_frame(edge_times[10], "behind, frame behind", 0)
            earliest = sync_edges[10] + gap
    def wrong_key(index):
        role, _, covered, _, bit0 = described[index]
        return role, covered, bit0

    wrong, wrong_by = await t3_seven_not_as_sent(bench, period, bit_ps, starts, expected, wrong_key)
    label = f"T3 seven-sample start bit {OS}x, P {period:.3f}"
    pulse_frames = sum(1 for item in described if item[1] is not None)
    dut._log.info("%s: %d places in the tick pattern with a start bit of %d tick samples "
                  "(tick phase, clocks to its %d ticks from the edge on): %s; %d pulses of 1..%d "
                  "clock samples (ceil(2P) = %d) on three consecutive of its tick samples, each "
                  "with data bit 0 high and low, after an idle gap of %d bit times and right "
                  "behind a clean frame: %d frames, %d with a pulse; pulses by (pass, tick "
                  "samples covered): %s; on exactly the third to fifth, by pass: %s, of them "
                  "with the low run before the pulse not long (spec 4.6): %s; %d records, %d "
                  "frames not as sent (data, flags, gap flag or timestamp) by (frame, tick "
                  "samples covered, data bit 0): %s", label, len(places), OS - 1,
                  OS,
                  [place[1] for place in places], len(combos), limit, limit, T3_START_GAP_BITS,
                  len(expected), pulse_frames, dict(sorted(covered_by.items())),
                  dict(sorted(exact.items())), dict(sorted(short_run.items())),
                  len(bench.frames), len(wrong), dict(sorted(wrong_by.items())))
    for index in wrong[:6]:
        near = [(cycle, t3_record_fields(frame)) for cycle, frame in bench.frames
                if starts[index] <= cycle < (starts + [math.inf] * 2)[index + 2]]
        dut._log.warning("%s: frame %d (%s, combination (first tick sample of three, anchor, "
                         "offset, length) %s, tick samples covered %s, pulse (first cycle, clock "
                         "samples) %s), sync_i start edge in cycle %d, sent (data, parity, "
                         "framing, break, trigger, gap, ts) %s; records (valid from cycle, "
                         "fields) up to the next frame's end: %s", label, index,
                         described[index][0], described[index][1], described[index][2],
                         described[index][3], starts[index], expected[index], near)
    assert places, f"{label}: no start bit of {OS - 1} tick samples in the tick pattern"
    assert all(exact.get(key) for key in ("gap", "behind")), \
        f"{label}: no pulse on exactly the third to fifth tick samples: {exact}"
    if base_seven:
        assert all(short_run.get(key) for key in ("gap", "behind")), \
            f"{label}: no low run before such a pulse that is not long: {short_run}"
    # The design against the model first, so that frames not as sent are
    # the model's as well.
    bench.check(label)
    assert len(bench.frames) == len(expected), \
        f"{label}: {len(bench.frames)} records for {len(expected)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {wrong[:6]}"
    dut._log.info("%s: %d frames as sent and as the model; the model's long starts by (base, "
                  "state): %s; with the start edge in reserve, by outcome: %s", label,
                  len(expected), t3_long_starts_by(bench), t3_long_alts_by(bench))
    states = {state for _, _, state in bench.model_long_starts}
    assert START in states, f"{label}: no long start to START"
    if base_seven:
        long_of = {cycle: (base, state) for cycle, base, state in bench.model_long_starts}
        turned = [cycle for cycle, _, how in bench.model_long_alts
                  if how == "A" and long_of.get(cycle) == (2, START)]
        assert turned, (f"{label}: no long start to START (lbase 2) with the start edge in "
                        f"reserve turned to it: {t3_long_alts_by(bench)}")


@only("t3_seven_os8_a", timeout_time=1500, timeout_unit="ms")
async def t3_seven_sweep_8p02_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 8.020 clocks (baud_inc
    535,532,082): in every start bit of seven tick samples, a high pulse of
    every length 1..17 clock samples on each three consecutive of its tick
    samples, data bit 0 high and low, after an idle gap and right behind a
    clean frame, a clean frame right behind each (t3_seven_sweep)."""
    await t3_seven_sweep(dut, 8.02, "channel-rx-t3-seven-8p02-os8")


@only("t3_seven_os8_b", timeout_time=1500, timeout_unit="ms")
async def t3_seven_sweep_9p44_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 9.44 clocks (baud_inc
    454,975,349): as at 8.020, pulses of 1..19 clock samples
    (t3_seven_sweep)."""
    await t3_seven_sweep(dut, 9.44, "channel-rx-t3-seven-9p44-os8")


# Tick periods under three clocks. At 2.1 a start bit of seven tick samples
# can have its first three within floor(2P) clocks of its edge, so that the
# low run before a pulse on its third to fifth is not long and the run after
# the pulse starts the frame: a long start to START placed for the pulse's
# end with the start edge in reserve, turned to that edge, to DATA, by its
# re-qualification (spec 4.3, "Which edge Y is"); at 2.2 and 2.6 the run
# before it is long, as at three clocks or more.


@only("t3_seven_os8_c", timeout_time=300, timeout_unit="ms")
async def t3_seven_sweep_2p1_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.1 clocks (baud_inc
    round(2^32 / 2.1)): the seven-sample sweep, pulses of 1..5 clock
    samples, also with low runs before the pulse that are not long, whose
    long starts keep the start edge in reserve and turn to it
    (t3_seven_sweep)."""
    await t3_seven_sweep(dut, 2.1, "channel-rx-t3-seven-2p1-os8", base_seven=True)


@only("t3_seven_os8_c", timeout_time=300, timeout_unit="ms")
async def t3_seven_sweep_2p2_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.2 clocks: the seven-sample
    sweep, pulses of 1..5 clock samples (t3_seven_sweep)."""
    await t3_seven_sweep(dut, 2.2, "channel-rx-t3-seven-2p2-os8")


@only("t3_seven_os8_c", timeout_time=300, timeout_unit="ms")
async def t3_seven_sweep_2p6_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.6 clocks: the seven-sample
    sweep, pulses of 1..6 clock samples (t3_seven_sweep)."""
    await t3_seven_sweep(dut, 2.6, "channel-rx-t3-seven-2p6-os8")


# ---- T3 at 8x, a seven-sample start bit behind a stop-bit pulse (spec 4.3 "Long start", 4.4)
# The seven-sample sweep's start bits and pulses (t3_seven_combos), each right
# behind a clean frame whose last stop bit carries a low pulse under two ticks:
# 1..floor(2P) clock samples, from any clock of the stop bit's last three tick
# periods, ending one clean clock before the start edge B behind it. The
# pulse's edge loads the start-edge register and locks it; unless the high run
# from the pulse's end to B releases the lock (spec 4.4), the pulse's edge is
# the frame's start edge and timestamp, while its samples must still follow B
# (spec 4.3, the first and second rows of the table of Y). Under three clocks a
# tick period can leave only the low run after a pulse on the start bit's third
# to fifth tick samples long (spec 4.6): with data bit 0 high that frame starts
# on the long start after tick B + 7.


def t3_lock_released(grid, high_from, low_at):
    """Spec 4.4: whether a high run of the synchronized line from cycle
    ``high_from`` to the cycle before ``low_at`` releases the edge lock:
    three of its tick samples and one clock sample more, before the first or
    after the third."""
    ticks = [cycle for cycle in grid.at_or_after(high_from, 3) if cycle < low_at]
    return len(ticks) == 3 and (ticks[0] > high_from or ticks[2] + 1 < low_at)


def t3_stop_tail_pulses(period):
    """The low pulses on a last stop bit, as (clocks from the pulse's first
    clock sample to the start edge behind the stop bit, clock samples): every
    first clock within the stop bit's last three tick periods, every length
    1..floor(2P) that ends one clean clock before that edge."""
    return [(before, length) for before in range(2, math.floor(3 * period) + 1)
            for length in range(1, min(math.floor(2 * period), before - 1) + 1)]


async def t3_seven_stop_sweep(dut, tick, seed, late_long_start=False):
    """8N1 frames at the nominal rate (tick period ``tick`` clocks, idle_gap
    1, the framing and break triggers on), in triples after an idle gap of
    T3_START_GAP_BITS bit times: a clean frame whose last stop bit carries a
    low pulse (t3_stop_tail_pulses: every placement), right behind it a
    frame with a start bit of seven tick samples and its high pulse (every
    combination of the seven-sample sweep, t3_seven_combos), data bit 0
    high and low, and a clean frame right behind that. Against the bytes
    sent: each frame gives one record, with its data, no parity error,
    framing error, break or trigger, the gap flag 1 for the first frame of a
    triple and 0 for the two right behind, and the timestamp of spec 4.4
    derived from the synchronized line (t3_lock_released): for the frame
    behind the stop pulse the pulse's edge where the high run from the
    pulse's end to the frame's own edge leaves the edge lock set, else its
    own edge; for the others their own edge (ts one more than the cycle in
    which the synchronized line first shows it, in this harness). Then every
    frame and hit against the model; a difference from the model is
    reported apart from those from the bytes sent, and fails the test too.
    With ``late_long_start`` the tick pattern must give a start bit whose
    low run before a pulse on exactly its third to fifth tick samples is not
    long (spec 4.6), with data bit 0 high, behind a stop pulse whose edge is
    its timestamp: the long start after tick B + 7 (spec 4.3, "Which edge Y
    is")."""
    rng = random.Random(seed)
    bench, grid, period, bit_ps, increment, limit, gap, earliest, places, combos = \
        await t3_seven_channel(dut, tick)
    tails = t3_stop_tail_pulses(period)
    expected, starts, described = [], [], []
    by_bit0 = {}                # data bit 0 of the seven-sample frame -> triples
    by_edge = {}                # (data bit 0, start edge of the timestamp) -> frames
    exact = short_run = late_long = 0
    for combo in combos:
        place, _, _, _, length = combo
        for bit0 in (1, 0):
            for before, tail_length in tails:
                lead_ps = t3_lead_time(bench, grid, earliest, place, bit_ps, rng)
                lead_times, lead_sync = t3_edges(bench, lead_ps, bit_ps, 10)
                seven_times, seven_sync = t3_edges(bench, lead_times[10], bit_ps, 10)
                behind_times, behind_sync = t3_edges(bench, seven_times[10], bit_ps, 10)
                edge = seven_sync[0]
                assert lead_sync[10] == edge, (combo, edge)
                first, covered = t3_seven_pulse(grid, combo, seven_sync)
                lead_data, behind_data = rng.getrandbits(8), rng.getrandbits(8)
                data = rng.getrandbits(8) & 0xFE | bit0
                lead_bits = t3_bits(lead_data)
                # The stop pulse's edge loads the register: the high run
                # before it, from the end of the lead frame's last 0 bit,
                # has released the lock. That run also passed the filter, which
                # a pulse under two ticks never flips back (spec 4.2), so no
                # completion here sets the filter and clears the lock (spec 4.3,
                # STOP1): the high runs alone decide the timestamp.
                tail = (edge - before, tail_length)
                high_from = lead_sync[max(k for k, level in enumerate(lead_bits) if not level) + 1]
                assert lead_sync[9] < tail[0] and t3_lock_released(grid, high_from, tail[0]), \
                    (combo, tail, lead_sync[9:])
                low_from = first + length if first == edge else edge
                # A high pulse under two ticks never releases the lock.
                assert first == edge or not t3_lock_released(grid, first, first + length), combo
                pulse_edge = not t3_lock_released(grid, sum(tail), low_from)
                await t3_drive(bench, zip(lead_times, lead_bits), [tail])
                await t3_drive(bench, zip(seven_times, t3_bits(data)), [(first, length)])
                await t3_drive(bench, zip(behind_times, t3_bits(behind_data)), [])
                # ts_i holds cycle + 1 in this harness (tb_ot_channel).
                expected += [(lead_data, 0, 0, 0, 0, 1, lead_sync[0] + 1),
                             (data, 0, 0, 0, 0, 0, (tail[0] if pulse_edge else low_from) + 1),
                             (behind_data, 0, 0, 0, 0, 0, behind_sync[0] + 1)]
                starts += [lead_sync[0], edge, behind_sync[0]]
                case = (covered, bit0, "pulse edge" if pulse_edge else "own edge")
                described += [("stop pulse", tail, case), ("seven", combo[1:], case),
                              ("behind", None, case)]
                by_bit0[bit0] = by_bit0.get(bit0, 0) + 1
                by_edge[case[1:]] = by_edge.get(case[1:], 0) + 1
                if covered == (2, 3, 4):
                    exact += 1
                    if not t3_run_is_long(increment, edge, first - 1):
                        short_run += 1
                        late_long += bit0 == 1 and pulse_edge
                earliest = behind_sync[10] + gap
    wrong, wrong_by = await t3_seven_not_as_sent(
        bench, period, bit_ps, starts, expected,
        lambda index: (described[index][0],) + described[index][2])
    label = f"T3 seven-sample start bit behind a stop-bit pulse {OS}x, P {period:.3f}"
    dut._log.info("%s: %d places in the tick pattern with a start bit of %d tick samples; %d "
                  "combinations of the seven-sample sweep, pulses of 1..%d clock samples; %d low "
                  "stop-bit pulses (clocks before the start edge 2..%d, 1..%d clock samples); %d "
                  "triples, %d frames; triples by data bit 0: %s; frames behind a stop pulse by "
                  "(data bit 0, timestamp): %s; %d pulses on exactly the third to fifth tick "
                  "samples, %d of them with the low run before the pulse not long (spec 4.6), %d "
                  "of those with data bit 0 high behind a stop pulse whose edge is the timestamp; "
                  "%d records, %d frames not as sent (data, flags, gap flag or timestamp) by "
                  "(frame, tick samples covered, data bit 0, timestamp): %s", label, len(places),
                  OS - 1, len(combos), limit, len(tails), math.floor(3 * period),
                  math.floor(2 * period), len(expected) // 3, len(expected),
                  dict(sorted(by_bit0.items())), dict(sorted(by_edge.items())), exact,
                  short_run, late_long, len(bench.frames), len(wrong),
                  dict(sorted(wrong_by.items())))
    for index in [index for index in wrong if index - 1 not in wrong][:6]:
        triple = index - index % 3
        near = [(cycle, t3_record_fields(frame)) for cycle, frame in bench.frames
                if starts[triple] <= cycle < (starts + [math.inf] * 4)[triple + 4]]
        dut._log.warning("%s: frame %d (%s %s, %s), sync_i start edges of the triple in cycles "
                         "%s, sent (data, parity, framing, break, trigger, gap, ts) %s; records "
                         "(valid from cycle, fields) up to the next triple's first frame's end: "
                         "%s", label, index, *described[index], starts[triple:triple + 3],
                         expected[index], near)
    assert places, f"{label}: no start bit of {OS - 1} tick samples in the tick pattern"
    assert exact, f"{label}: no pulse on exactly the third to fifth tick samples"
    assert all(by_edge.get((bit0, "pulse edge")) for bit0 in (1, 0)), \
        f"{label}: no stop pulse's edge as a timestamp: {by_edge}"
    if late_long_start:
        assert late_long, (f"{label}: no pulse on the third to fifth tick samples after a low "
                           f"run that is not long, data bit 0 high, behind a stop pulse's edge")
    model_error = None
    try:
        bench.check(label)
    except Exception as error:          # reported apart, raised below
        model_error = error
        dut._log.warning("%s: the design differs from the model (first difference): %s", label,
                         error)
        t3_model_differences(bench, label)
    assert len(bench.frames) == len(expected), \
        f"{label}: {len(bench.frames)} records for {len(expected)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {wrong[:6]}"
    if model_error is not None:
        raise model_error
    dut._log.info("%s: %d frames as sent and as the model; the model's long starts by (base, "
                  "state): %s; with the start edge in reserve, by outcome: %s; frame completions "
                  "that set the filter: %d", label, len(expected), t3_long_starts_by(bench),
                  t3_long_alts_by(bench), len(bench.model_set_cycles))
    assert bench.model_long_starts, f"{label}: no long start"


def t3_model_differences(bench, label):
    """Logs how many records differ from the model's frames (by the cycle
    in which each becomes valid and its fields) in either direction."""
    model = RxModel(OS, ACC_W_PARAM)
    model.pending = list(bench.model.pending)
    frames = model.run(bench.transitions(), bench.cycle_now(), ts_of=lambda c: c + 1)
    want = {(frame.done_cycle + 1, (frame.data, frame.parity_err, frame.framing_err, frame.brk,
                                    frame.trigger, frame.gap, frame.ts)) for frame in frames}
    seen = {(cycle, t3_record_fields(frame)) for cycle, frame in bench.frames}
    bench.dut._log.warning("%s: %d records, the model %d frames; %d records the model does not "
                           "give, first %s; %d model frames the design does not give, first %s",
                           label, len(seen), len(want), len(seen - want),
                           sorted(seen - want)[:3], len(want - seen), sorted(want - seen)[:3])


# The seven-sample start bits behind a stop-bit pulse at tick periods under
# three clocks, ACC_W 32: at 2.05 and 2.1 the low run before a pulse on the
# start bit's third to fifth tick samples can be short of two ticks (the
# long start comes after tick B + 7), at 2.2 and 2.6 it is long.


@only("t3_seven_stop_os8_a", timeout_time=400, timeout_unit="ms")
async def t3_seven_stop_sweep_2p05_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.05 clocks (baud_inc
    round(2^32 / 2.05)): every seven-sample start bit and pulse of 1..5
    clock samples, right behind a frame with a low pulse of 1..4 clock
    samples on its last stop bit at every placement, data bit 0 high and
    low, a clean frame right behind each (t3_seven_stop_sweep)."""
    await t3_seven_stop_sweep(dut, 2.05, "channel-rx-t3-seven-stop-2p05-os8", late_long_start=True)


@only("t3_seven_stop_os8_a", timeout_time=400, timeout_unit="ms")
async def t3_seven_stop_sweep_2p1_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.1 clocks: as at 2.05
    (t3_seven_stop_sweep)."""
    await t3_seven_stop_sweep(dut, 2.1, "channel-rx-t3-seven-stop-2p1-os8", late_long_start=True)


@only("t3_seven_stop_os8_b", timeout_time=200, timeout_unit="ms")
async def t3_seven_stop_sweep_2p2_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.2 clocks: as at 2.05, the
    low run before a pulse on the third to fifth tick samples long
    (t3_seven_stop_sweep)."""
    await t3_seven_stop_sweep(dut, 2.2, "channel-rx-t3-seven-stop-2p2-os8")


@only("t3_seven_stop_os8_b", timeout_time=400, timeout_unit="ms")
async def t3_seven_stop_sweep_2p6_os8(dut):
    """cp_rx_long_start: T3 at 8x, tick period 2.6 clocks: as at 2.2, pulses
    of 1..6 clock samples in the start bit, 1..5 on the stop bit
    (t3_seven_stop_sweep)."""
    await t3_seven_stop_sweep(dut, 2.6, "channel-rx-t3-seven-stop-2p6-os8")


# ------------- T3 at 8x, low pulses on an idle line three tick samples apart
# A low pulse under two ticks (1..ceil(2P) clock samples) ends "before"
# clocks before a tick T1 and the line is high from there over exactly the
# three tick samples T1..T3, to "after" clocks after T3; then either a second
# such pulse and idle line, or a real start edge. Over such a high run the
# edge lock releases (spec 4.4) only with a clock sample of it before T1 or
# after T3: with neither the pulse's edge is the start edge.
T3_IDLE_PAIR_TICKS = 5          # ticks of high line before each pulse, at least


def t3_idle_spacing(grid, earliest, before, after):
    """The first tick T1 from cycle ``earliest`` on, up to T3_SCAN_CYCLES,
    with more than ``before`` clocks from the tick before it and more than
    ``after`` from T3 (the second tick after T1) to the tick after T3: (T1,
    T3), or None."""
    cycle = earliest
    while cycle < earliest + T3_SCAN_CYCLES:
        ticks = grid.at_or_after(cycle, 4)
        if ticks[0] - grid.before(ticks[0], 1) > before and ticks[3] - ticks[2] > after:
            return ticks[0], ticks[2]
        cycle = ticks[0] + 1
    return None


def t3_idle_allowed(grid, earliest, period):
    """The (before, after) clock counts, each 0..ceil(P) - 1, that the tick
    pattern allows around three tick samples from cycle ``earliest`` on."""
    counts = range(math.ceil(period))
    return sorted((before, after) for before in counts for after in counts
                  if t3_idle_spacing(grid, earliest, before, after))


async def t3_idle_pulse_pairs(dut, tick, seed):
    """Idle line at 8x (tick period ``tick`` clocks, idle_gap 1): two low
    pulses under two ticks, every pair of lengths 1..ceil(2P), with a high
    run of exactly three tick samples between them (none, one or the most
    clock samples of it that the tick pattern allows before the first and
    after the third) and no start edge after them, each pair
    T3_IDLE_PAIR_TICKS ticks after the last. No record, and the model
    starts no frame."""
    rng = random.Random(seed)
    increment = t3_increment(tick)
    bench, grid, period, bit_ps = await t3_channel(dut, increment, idle_gap=1)
    limit = math.ceil(2 * period)
    await bench.off_edge()
    earliest = bench.cycle_now() + 2 * limit
    # None, one, and the most clock samples that the tick pattern allows.
    allowed = t3_idle_allowed(grid, earliest, period)
    counts = {0, 1, max(before for before, _ in allowed)}
    spacings = [spacing for spacing in allowed if set(spacing) <= counts]
    combos = [(first, second, spacing) for first in range(1, limit + 1)
              for second in range(1, limit + 1) for spacing in spacings]
    rng.shuffle(combos)
    for first_length, second_length, (before, after) in combos:
        spacing = t3_idle_spacing(grid, earliest + first_length + before, before, after)
        assert spacing, f"no three tick samples with {(before, after)} from cycle {earliest}"
        high_first, high_third = spacing
        pulses = [(high_first - before - first_length, first_length),
                  (high_third + after + 1, second_length)]
        assert not t3_run_is_long(increment, pulses[0][0], pulses[0][0] + first_length - 1)
        await t3_drive(bench, [], pulses)
        earliest = high_third + after + 1 + second_length + T3_IDLE_PAIR_TICKS * math.ceil(period)
    await Timer(int(2 * bit_ps), unit="ps")
    label = f"T3 idle low pulse pairs {OS}x, P {period:.3f}"
    dut._log.info("%s: %d pairs of low pulses of 1..%d clock samples (ceil(2P) = %d), a high "
                  "run of three tick samples between them with (before, after) clock samples "
                  "%s; %d records", label, len(combos), limit, limit, spacings,
                  len(bench.frames))
    bench.check(label)
    dut._log.info("%s: the model: %d starts, %d false starts", label, len(bench.model_starts),
                  len(bench.model_false_starts))
    assert not bench.frames, f"{label}: {len(bench.frames)} records, first {bench.frames[:3]}"
    assert not bench.model_starts and not bench.model_false_starts, \
        f"{label}: the model started a frame: {bench.model_starts[:3]}"


async def t3_idle_pulse_starts(dut, tick, seed):
    """Idle line at 8x (tick period ``tick`` clocks, idle_gap 1, the framing
    and break triggers on): a low pulse under two ticks (every length
    1..ceil(2P)), a high run of exactly three tick samples with every pair of
    counts 0..ceil(P) - 1 of clock samples of it before the first and after
    the third that the tick pattern allows, then a real start edge and an 8N1
    frame, T3_START_GAP_BITS bit times of idle line before the pulse. Each
    frame gives one record with its data, no parity error, framing error,
    break or trigger, the gap flag 1, and the timestamp of spec 4.4: the
    pulse's edge when the high run has no clock sample before its first tick
    sample or after its third, else the real edge; every frame and hit also
    as the model gives it."""
    rng = random.Random(seed)
    increment = t3_increment(tick)
    bench, grid, period, bit_ps = await t3_channel(dut, increment, trig_framing_en=1,
                                                   trig_break_en=1, idle_gap=1)
    limit = math.ceil(2 * period)
    gap = math.ceil(T3_START_GAP_BITS * OS * period)
    expected, starts, described = [], [], []
    held = 0
    await bench.off_edge()
    earliest = bench.cycle_now() + gap
    allowed = t3_idle_allowed(grid, earliest, period)
    combos = [(length, before, after) for length in range(1, limit + 1)
              for before, after in allowed]
    for length, before, after in combos:
        spacing = t3_idle_spacing(grid, earliest + length + before, before, after)
        assert spacing, f"no three tick samples with {(before, after)} from cycle {earliest}"
        high_first, high_third = spacing
        pulse = (high_first - before - length, length)
        edge = high_third + after + 1
        start_ps = t3_time_for(bench, edge, rng.choice(T3_EDGE_NS))
        edge_times, sync_edges = t3_edges(bench, start_ps, bit_ps, 10)
        assert sync_edges[0] == edge, (edge, sync_edges[0])
        data = rng.getrandbits(8)
        await t3_drive(bench, zip(edge_times, t3_bits(data)), [pulse])
        pulse_edge = before == 0 and after == 0
        held += pulse_edge
        expected.append((data, 0, 0, 0, 0, 1, (pulse[0] if pulse_edge else edge) + 1))
        starts.append(pulse[0])
        described.append((length, before, after, pulse, edge))
        earliest = sync_edges[10] + gap
    await Timer(int(3 * bit_ps), unit="ps")
    received = t3_received(bench, t3_spans(starts, period))
    wrong = [index for index, got in enumerate(received)
             if [t3_record_fields(frame) for frame in got] != [expected[index]]]
    label = f"T3 idle low pulse before a start edge {OS}x, P {period:.3f}"
    dut._log.info("%s: %d frames, each after a low pulse of 1..%d clock samples (ceil(2P) = "
                  "%d) and a high run of three tick samples with (before, after) clock samples of "
                  "it before the first and after the third, %d pairs of 0..%d each; %d with the "
                  "pulse's edge as the start edge; %d records, %d frames not as sent (data, "
                  "flags, gap flag or timestamp)", label, len(expected), limit, limit,
                  len(allowed), math.ceil(period) - 1, held, len(bench.frames), len(wrong))
    for index in wrong[:6]:
        dut._log.warning("%s: frame %d ((length, before, after) %s, pulse (first cycle, clock "
                         "samples) %s, sync_i start edge in cycle %d): sent (data, parity, "
                         "framing, break, trigger, gap, ts) %s, received %s", label, index,
                         described[index][:3], described[index][3], described[index][4],
                         expected[index], [t3_record_fields(f) for f in received[index]])
    assert held, f"{label}: no pulse whose edge is the start edge"
    bench.check(label)
    assert len(bench.frames) == len(expected), \
        f"{label}: {len(bench.frames)} records for {len(expected)} frames sent"
    assert not wrong, f"{label}: {len(wrong)} frames not as sent, first {wrong[:6]}"
    dut._log.info("%s: %d frames as sent and as the model", label, len(expected))


@only("t3_idle_os8", timeout_time=200, timeout_unit="ms")
async def t3_idle_pulse_pairs_3p3_os8(dut):
    """cp_rx_t3_pulse: T3 at 8x on an idle line, tick period 3.3 clocks: two
    low pulses of 1..7 clock samples three tick samples apart, no start edge
    after them: no record, no frame (t3_idle_pulse_pairs)."""
    await t3_idle_pulse_pairs(dut, 3.3, "channel-rx-t3-idle-pairs-3p3-os8")


@only("t3_idle_os8", timeout_time=200, timeout_unit="ms")
async def t3_idle_pulse_pairs_8p02_os8(dut):
    """cp_rx_t3_pulse: T3 at 8x on an idle line, tick period 8.020 clocks:
    as at 3.3, pulses of 1..17 clock samples (t3_idle_pulse_pairs)."""
    await t3_idle_pulse_pairs(dut, 8.02, "channel-rx-t3-idle-pairs-8p02-os8")


@only("t3_idle_os8", timeout_time=200, timeout_unit="ms")
async def t3_idle_pulse_pairs_9p44_os8(dut):
    """cp_rx_t3_pulse: T3 at 8x on an idle line, tick period 9.44 clocks: as
    at 3.3, pulses of 1..19 clock samples (t3_idle_pulse_pairs)."""
    await t3_idle_pulse_pairs(dut, 9.44, "channel-rx-t3-idle-pairs-9p44-os8")


@only("t3_idle_os8", timeout_time=300, timeout_unit="ms")
async def t3_idle_pulse_start_3p3_os8(dut):
    """cp_rx_t3_pulse, cp_rx_start_edge_early: T3 at 8x, tick period 3.3
    clocks: a low pulse of 1..7 clock samples on an idle line, three tick
    samples of high line, then a frame: as sent, with the start edge of spec
    4.4, and as the model (t3_idle_pulse_starts)."""
    await t3_idle_pulse_starts(dut, 3.3, "channel-rx-t3-idle-start-3p3-os8")


@only("t3_idle_os8", timeout_time=600, timeout_unit="ms")
async def t3_idle_pulse_start_8p02_os8(dut):
    """cp_rx_t3_pulse, cp_rx_start_edge_early: T3 at 8x, tick period 8.020
    clocks: as at 3.3, pulses of 1..17 clock samples
    (t3_idle_pulse_starts)."""
    await t3_idle_pulse_starts(dut, 8.02, "channel-rx-t3-idle-start-8p02-os8")


@only("t3_idle_os8", timeout_time=600, timeout_unit="ms")
async def t3_idle_pulse_start_9p44_os8(dut):
    """cp_rx_t3_pulse, cp_rx_start_edge_early: T3 at 8x, tick period 9.44
    clocks: as at 3.3, pulses of 1..19 clock samples
    (t3_idle_pulse_starts)."""
    await t3_idle_pulse_starts(dut, 9.44, "channel-rx-t3-idle-start-9p44-os8")


# ------------------------------------- 8x samples settled by the next clock
@only("os8", timeout_time=100, timeout_unit="ms")
async def late_fix_os8(dut):
    """cp_rx_late_fix_data, cp_rx_late_false_start (spec 4.3, OVERSAMPLE 8):
    8N1 frames at 115,200 baud on the tick grid (each bit edge ``lag``
    clocks before its first tick sample), with votes that end in a run of
    three tick samples whose clock before the first has the other level, so
    that the next clock sample settles the sample. In data bit 2 (low) a
    high pulse from the clock of its tick index 4 to that of index 6, the
    sample tick: the bit, 1 at the tick, settles to 0 in the next cycle. In
    data bit 5 (high) a low pulse from the clock of index 2 to the clock
    before index 4: the bit settles to the 1 it had. Then, on an idle line,
    a low level from an edge to the clock before the fourth tick sample
    after it: START goes on to DATA at the re-qualification tick and turns
    into a false start in the next cycle. Against the model (each settled
    sample in the cycle it gives, no record from the false start) and the
    bytes sent."""
    bench = ChannelBench(dut)
    await bench.start()
    await bench.apply(cfg_for(data_bits=8, two_stop=0))
    grid = TickGrid(bench.adopts[-1], BAUD_INC)
    period = (1 << ACC_W_PARAM) / BAUD_INC
    await bench.off_edge()
    data = 0x23                 # bit 2 low, bit 5 high
    changed_bit, kept_bit = 2, 5
    levels, sent, want_fixes, want_false = [], [], [], []
    first_tick = grid.at_or_after(bench.cycle_now() + 4 * OS * round(period), 1)[0]
    for lag in (1, round(period / 2), math.floor(period) - 2):
        # ticks[0] is the first low tick sample of the start bit (tick a of
        # the spec's timing table); bit m's samples are ticks[8m .. 8m+7].
        ticks = grid.at_or_after(first_tick, 12 * OS)
        for position in range(10):
            level = 0 if position == 0 else (data >> (position - 1)) & 1 if position < 9 else 1
            levels.append((ticks[OS * position] - lag, level))
        high = ticks[OS * (1 + changed_bit):]
        levels += [(high[4], 1), (high[6] + 1, 0)]
        want_fixes.append((high[6] + 1, "data", changed_bit, 1, 0))
        low = ticks[OS * (1 + kept_bit):]
        levels += [(low[2], 0), (low[4], 1)]
        want_fixes.append((low[6] + 1, "data", kept_bit, 1, 1))
        sent.append(data)
        # Idle, then a low level over tick samples 0..3 and the clock before 4.
        cut = grid.at_or_after(ticks[11 * OS], OS)
        levels += [(cut[0] - lag, 0), (cut[4], 1)]
        want_fixes.append((cut[6] + 1, "start", 1))
        want_false.append(cut[6] + 1)
        first_tick = grid.at_or_after(cut[0] + 3 * OS * round(period), 1)[0]
    for cycle, level in sorted(levels):
        wait = bench.edge0_ps + (cycle - 1) * PERIOD_PS - PERIOD_PS // 2 - now_ps()
        assert wait > 0, f"level change for cycle {cycle} scheduled too late"
        await Timer(wait, unit="ps")
        bench.line.value = level
    await Timer(3 * OS * round(period) * PERIOD_PS, unit="ps")
    frames = bench.check("late fix")
    model = RxModel(OS, ACC_W_PARAM)
    model.pending = list(bench.model.pending)
    model.run(bench.transitions(), bench.cycle_now(), ts_of=lambda c: c + 1)
    assert [frame.data for _, frame in bench.frames] == sent, \
        f"records {[frame for _, frame in bench.frames]}, sent {sent}"
    assert all(lead == 0 for _, lead in model.starts), f"starts {model.starts}"
    assert model.late_fixes == want_fixes, f"settled samples {model.late_fixes}, want {want_fixes}"
    assert model.false_starts == want_false, f"false starts {model.false_starts}"
    dut._log.info("late fix 8x: %d frames as sent, %d data bits settled (%d changed), %d "
                  "re-qualifications turned into false starts, all as the model",
                  len(frames), 2 * len(sent), len(sent), len(want_false))
    dut._log.info("cover: cp_rx_late_fix_data")
    dut._log.info("cover: cp_rx_late_false_start")
