"""ot_channel: configuration adoption (spec 2.1, 2.3), trigger behaviour (spec
5), frames across an arm (spec 4.4) and the capture bit and in-flight flag
(spec 4.5, 7.3). UART frames on rx_i at 1 Mbaud; pend_i / pend_cfg_i driven
as ot_cfg_shadow drives them, ts_clear_i as the controller's ts_clear_o
(three cycles per arm), capture_i and fire_i as the controller's capture and
fire, frame_ready_i as the packer's grant; adopt_o, hit_o, inflight_o and
every frame checked against the receiver and trigger models, cycle for cycle.
"""
BUILD = {
    "toplevel": "tb_ot_channel",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/common/ot_sync_2ff.sv", "rtl/uart/ot_tick_gen.sv", "rtl/uart/ot_low_run.sv",
                "rtl/uart/ot_glitch_filter.sv", "rtl/uart/ot_uart_rx.sv", "rtl/uart/ot_trig_match.sv",
                "rtl/uart/ot_channel.sv", "tests/unit/tb_ot_channel.sv"],
    "variants": [{"name": "os16", "parameters": {"OVERSAMPLE": 16}},
                 {"name": "os8", "parameters": {"OVERSAMPLE": 8}},
                 {"name": "acc_w32", "parameters": {"OVERSAMPLE": 16, "ACC_W": 32}},
                 {"name": "acc_w16", "parameters": {"OVERSAMPLE": 16, "ACC_W": 16}},
                 {"name": "adopt_diff_os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}}],
    "timeout_s": 600,
}

import ast
import bisect
import copy
import math
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange, with_timeout
from cocotbext.uart import UartSource

from model.ot_types import ChCfg, Frame, PAR_EVEN, PAR_NONE, PAR_ODD, baud_inc_for
from model.rx_model import (BREAK_WAIT, HUNT, LINE_WAIT, FrameRegister, RxModel,
                            inflight_cycles, tick_cycles, ts_clear_window)
from model.trig_model import channel_hits, clamp_ch_cfg

CLK_NS = 20
FIRST_RISE_NS = CLK_NS // 2     # the clock starts low
BAUD = 1_000_000
BIT_NS = 1_000_000_000 // BAUD  # 50 clocks: every line change stays on the falling edge
BIT_CYCLES = BIT_NS // CLK_NS
SLOW_BAUD = 500_000             # a second rate for an adoption that changes baud_inc
PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
OVERSAMPLE = PARAMS.get("OVERSAMPLE", 16)
ACC_W = PARAMS.get("ACC_W", 24)
BAUD_INC = baud_inc_for(BAUD, OVERSAMPLE, acc_w=ACC_W)
RESET_CYCLES = 4
FULL_MASK = 0x1FF


def ch_cfg(**fields):
    """An enabled 8N1 channel at the test rate, with the given changes."""
    cfg = ChCfg(enable=1, baud_inc=BAUD_INC)
    for name, value in fields.items():
        setattr(cfg, name, value)
    return cfg


def pattern(*values, mask=FULL_MASK):
    return dict(pat_len=len(values), pat_byte=list(values) + [0] * (4 - len(values)),
                pat_mask=[mask] * len(values) + [0] * (4 - len(values)))


def parity_bit(data, parity):
    ones = bin(data).count("1") & 1
    return ones if parity == PAR_EVEN else ones ^ 1


async def reset_idle(dut):
    """Reset for RESET_CYCLES rising edges with the inputs idle (rx_i high,
    no pending configuration, ts_clear_i and capture_i low, fire_i and
    frame_ready_i high), released at the falling edge after them."""
    dut.rst_ni.value = 0
    dut.rx_i.value = 1
    dut.pend_i.value = 0
    dut.pend_cfg_i.value = ChCfg().pack()
    dut.ts_clear_i.value = 0
    dut.capture_i.value = 0
    dut.fire_i.value = 1
    dut.frame_ready_i.value = 1
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


class ChannelBench:
    """Drives one channel, plays the configuration shadow, records outputs.

    Cycle k is the period that begins with the k-th rising edge (from 0)
    after reset release, as in the receiver model; ts_i holds k + 1 then.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = -1
        self.release_edge = None
        self.apply_queue = []   # one cfg per cycle, applied in that cycle
        self.cfg_log = []       # (pending-from cycle, raw cfg) for the model
        self.apply_cycles = []
        self.clear_cycles = set()   # cycles with ts_clear_i high
        self.adopts, self.hits, self.frames = [], [], []
        self.rx_changes = []    # (sim time ns, level)
        self.errors = []
        self.sources = {}
        # capture_i, fire_i and frame_ready_i per cycle (the controller and
        # the packer); inflight_o seen per cycle
        self.capture_fn = lambda cycle: 0
        self.fire_fn = lambda cycle: 1
        self.ready_fn = lambda cycle: 1
        self.inflight = set()

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
        await reset_idle(dut)
        release_ns = round(get_sim_time("ns"))
        self.release_edge = (release_ns - FIRST_RISE_NS) // CLK_NS + 1
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._rx_monitor())

    # ------------------------------------------------------------ monitors
    async def _rx_monitor(self):
        while True:
            await ValueChange(self.dut.rx_i)
            self.rx_changes.append((round(get_sim_time("ns")), int(self.dut.rx_i.value)))

    async def _cycle_loop(self):
        dut = self.dut
        pend, pend_cfg = 0, ChCfg()
        applied, adopted = None, 0
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            # ot_cfg_shadow: an apply sets the flag (even with an adoption),
            # an adoption alone clears it
            if applied is not None:
                pend, pend_cfg = 1, applied
                self.cfg_log.append((self.cycle, copy.deepcopy(applied)))
            elif adopted:
                pend = 0
            dut.pend_i.value = pend
            dut.pend_cfg_i.value = pend_cfg.pack()
            dut.ts_clear_i.value = int(self.cycle in self.clear_cycles)
            dut.capture_i.value = int(bool(self.capture_fn(self.cycle)))
            dut.fire_i.value = int(bool(self.fire_fn(self.cycle)))
            dut.frame_ready_i.value = int(bool(self.ready_fn(self.cycle)))
            applied = self.apply_queue.pop(0) if self.apply_queue else None
            if applied is not None:
                self.apply_cycles.append(self.cycle)
            await FallingEdge(dut.clk_i)
            adopted = int(dut.adopt_o.value)
            if adopted:
                self.adopts.append(self.cycle)
                if not pend:
                    self.errors.append(f"cycle {self.cycle}: adopt_o without pend_i")
            if int(dut.hit_o.value):
                self.hits.append(self.cycle)
            if int(dut.inflight_o.value):
                self.inflight.add(self.cycle)
            if int(dut.frame_valid_o.value) and int(dut.frame_ready_i.value):
                self.frames.append((self.cycle, Frame.unpack(int(dut.frame_o.value))))

    def transitions(self):
        """rx_i changes as (cycle, level): the edge starting that cycle samples it."""
        out = []
        for time_ns, level in self.rx_changes:
            phase = (time_ns - FIRST_RISE_NS) % CLK_NS
            assert phase != 0, f"rx_i changed on a rising edge at {time_ns} ns"
            edge = (time_ns - FIRST_RISE_NS) // CLK_NS + 1
            out.append((edge - self.release_edge, level))
        return out

    # ------------------------------------------------------------- stimulus
    def clear_in(self, count):
        """ts_clear_i high for one cycle, ``count`` cycles from now; returns
        that cycle."""
        cycle = self.cycle + count
        assert count >= 1, "a clear must be scheduled ahead of the cycle loop"
        self.clear_cycles.add(cycle)
        return cycle

    def arm_in(self, count):
        """An arm taking effect ``count`` cycles from now: ts_clear_i high in
        that cycle and the two after it, as the controller drives it (spec
        4.4); returns the arm cycle."""
        cycle = self.cycle + count
        assert count >= 1, "an arm must be scheduled ahead of the cycle loop"
        self.clear_cycles.update(ts_clear_window([cycle]))
        return cycle

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def apply(self, *cfgs):
        """Apply each cfg in consecutive cycles; returns the first apply cycle."""
        self.apply_queue.extend(copy.deepcopy(cfg) for cfg in cfgs)
        for _ in range(len(cfgs) + 4):
            await FallingEdge(self.dut.clk_i)
            if not self.apply_queue:
                return self.apply_cycles[-len(cfgs)]
        raise AssertionError("apply not taken within a few cycles")

    def _source(self, bits, stop_bits, baud):
        key = (bits, stop_bits, baud)
        if key not in self.sources:
            # created while the line idles high, so its initial drive of 1
            # changes nothing
            self.sources[key] = UartSource(self.dut.rx_i, baud=baud, bits=bits,
                                           stop_bits=stop_bits)
        return self.sources[key]

    async def send(self, data, data_bits=8, parity=PAR_NONE, stop_bits=1,
                   bad_parity=0, baud=BAUD):
        """One frame through cocotbext-uart's UartSource; the parity bit, if
        any, rides as an extra data bit above the data. ``baud`` must divide
        the bit time into whole clocks so line changes stay off the rising edge."""
        await FallingEdge(self.dut.clk_i)
        bits, word = data_bits, data & ((1 << data_bits) - 1)
        if parity != PAR_NONE:
            word |= (parity_bit(word, parity) ^ bad_parity) << data_bits
            bits += 1
        source = self._source(bits, stop_bits, baud)
        source.write_nowait([word])
        frame_ns = (bits + 1 + stop_bits + 2) * (1_000_000_000 // baud)
        await with_timeout(source.wait(), frame_ns, "ns")

    async def send_levels(self, levels, last_cycles=BIT_CYCLES):
        """Bits by hand (framing errors, breaks): one level per bit time, the
        last one for ``last_cycles`` clocks."""
        await FallingEdge(self.dut.clk_i)
        for index, level in enumerate(levels):
            self.dut.rx_i.value = level
            last = index == len(levels) - 1
            await Timer((last_cycles if last else BIT_CYCLES) * CLK_NS, "ns")
        self.dut.rx_i.value = 1

    async def send_bad_stop(self, data, data_bits=8, parity=PAR_NONE, stop_bits=1,
                            bad_stop=1, low_bits=1):
        """A frame whose stop bit ``bad_stop`` (1 or 2) is low for its whole
        bit time; a low last stop bit stays low for ``low_bits`` bit times in
        all (the receiver waits in LINE_WAIT for the line to rise, spec 4.3)."""
        bits = [(data >> k) & 1 for k in range(data_bits)]
        if parity != PAR_NONE:
            bits.append(parity_bit(data & ((1 << data_bits) - 1), parity))
        stops = [1] * stop_bits
        stops[bad_stop - 1] = 0
        if bad_stop == stop_bits:
            await self.send_levels([0] + bits + stops, last_cycles=int(BIT_CYCLES * low_bits))
        else:
            await self.send_levels([0] + bits + stops)

    async def send_break(self, bit_times=14):
        await self.send_levels([0] * bit_times + [1])

    async def idle(self, bit_times=3):
        await self.cycles(bit_times * BIT_CYCLES)

    # ---------------------------------------------------------------- check
    async def finish_and_check(self, label, initial_cfg=None):
        """Run the models on what was driven and compare every output.

        Returns the model frames (with hit set) for scenario checks."""
        await self.idle(4)
        end_cycle = self.cycle  # every cycle below this one has been observed
        model = RxModel(oversample=OVERSAMPLE, acc_w=ACC_W)
        for pending_from, cfg in self.cfg_log:
            model.set_cfg(pending_from, cfg)
        frames = model.run(self.transitions(), end_cycle, ts_of=lambda c: c + 1,
                           ts_clear_cycles=sorted(self.clear_cycles),
                           capture_at=self.capture_fn)
        hits = channel_hits(frames, model.adopt_cycles, self.cfg_log, initial_cfg,
                            fire_at=self.fire_fn, acc_w=ACC_W)
        register = FrameRegister(model.ts_clear)
        done_at = {f.done_cycle: f for f in frames}
        for cycle in range(end_cycle):
            register.step(cycle, int(bool(self.ready_fn(cycle))), done_at.get(cycle))
        taken_at = {id(f): c for c, f in register.taken}
        log = self.dut._log
        assert not self.errors, f"{label}: " + "; ".join(self.errors)
        got_adopts = [c for c in self.adopts if c < end_cycle]
        assert got_adopts == model.adopt_cycles, (
            f"{label}: adopt_o in cycles {got_adopts}, model {model.adopt_cycles} "
            f"(applies in {self.apply_cycles})")
        want_hits = [f.strobe_cycle for f, hit in zip(frames, hits) if hit]
        got_hits = [c for c in self.hits if c < end_cycle]
        assert got_hits == want_hits, (
            f"{label}: hit_o in cycles {got_hits}, model strobes {want_hits}")
        got_frames = [(c, f) for c, f in self.frames if c < end_cycle]
        assert len(got_frames) == len(frames), (
            f"{label}: {len(got_frames)} frames, model {len(frames)}: "
            f"{[f for _, f in got_frames]} vs {frames}")
        for index, ((cycle, got), want) in enumerate(zip(got_frames, frames)):
            expected = Frame(ts=want.ts, data=want.data, parity_err=want.parity_err,
                             framing_err=want.framing_err, brk=want.brk,
                             trigger=want.trigger, gap=want.gap, capt=want.capt)
            assert got == expected, (
                f"{label}: frame {index} taken in cycle {cycle}: {got}, model {expected} "
                f"(strobe {want.strobe_cycle}, done {want.done_cycle})")
            assert cycle == taken_at.get(id(want)), (
                f"{label}: frame {index} taken in cycle {cycle}, model "
                f"{taken_at.get(id(want))} (done {want.done_cycle})")
        want_inflight, still_open = inflight_cycles(frames, register, model.dropped)
        got_inflight = {c for c in self.inflight if c < end_cycle}
        assert not still_open, f"{label}: captured frames still in flight at the end: {still_open}"
        if got_inflight != want_inflight:
            first = min(got_inflight ^ want_inflight)
            raise AssertionError(
                f"{label}: inflight_o differs from the model first in cycle {first}: design "
                f"{int(first in got_inflight)}, model {int(first in want_inflight)}")
        log.info("%s: %d frames (%d captured, %d flagged), %d hits, %d in-flight cycles, "
                 "adoptions %s agree with the model", label, len(frames),
                 sum(f.capt for f in frames), sum(f.trigger for f in frames), len(want_hits),
                 len(want_inflight), model.adopt_cycles)
        return frames, model


def hit_of(frame):
    return getattr(frame, "hit", 0)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_apply_idle_timing(dut):
    """Apply while idle: adopt_o in the cycle after the apply (the first
    cycle of pend_i), new settings from the cycle after that (spec 2.3).

    Then applies are swept across a frame's start edge, 0..40 clocks after
    rx_i fell (clock by clock around the idle point): while the filtered
    line is still high the frame runs under the new settings (new pattern,
    or enable on a disabled channel); once the receiver has left HUNT the
    adoption waits for the frame's end.
    Cover: cp_cfg_apply_midframe (the deferred sweep points).
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(5)
    applied = await bench.apply(ch_cfg(**pattern(0x41)))
    await bench.send(0x41)
    await bench.send(0x42)
    await bench.idle()
    # 7E1 from here on, pattern 0x15
    applied_b = await bench.apply(ch_cfg(data_bits=7, parity=PAR_EVEN, **pattern(0x15)))
    await bench.send(0x15, data_bits=7, parity=PAR_EVEN)
    await bench.idle()
    idle_applies = [applied, applied_b]
    sweep = []
    for before, after in ((ch_cfg(**pattern(0x42)), ch_cfg(**pattern(0x41))),
                          (ch_cfg(enable=0, **pattern(0x41)), ch_cfg(**pattern(0x41)))):
        for offset in list(range(0, 24)) + [28, 34, 40]:
            idle_applies.append(await bench.apply(before))
            await bench.idle(1)
            sender = cocotb.start_soon(bench.send(0x41))
            await bench.cycles(offset)
            sweep.append(await bench.apply(after))
            await sender
            await bench.idle(3)
    frames, model = await bench.finish_and_check("idle timing")
    for apply_cycle in idle_applies:
        assert apply_cycle + 1 in model.adopt_cycles, "model: idle adoption not at a+1"
    early = [a for a in sweep if a + 1 in model.adopt_cycles]
    late = [a for a in sweep if a + 1 not in model.adopt_cycles]
    assert early and late, f"sweep did not cross the idle point: {early} {late}"
    dut._log.info("sweep: %d applies adopted at once, %d deferred", len(early), len(late))
    dut._log.info("cover: cp_cfg_apply_midframe (sweep)")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_apply_midframe(dut):
    """Apply during a frame: the frame finishes under the old settings (data
    bits, parity, stop bits, pattern), adoption at the next idle point, the
    next frame under the new ones. Also applies during a second stop bit and
    one that changes the rate (the frame in flight keeps the old rate). An
    apply during a break is adopted at once (BREAK_WAIT is an idle point,
    spec 2.3), and the break still gives one record and nothing until the
    line idles. Cover: cp_cfg_apply_midframe, cp_cfg_adopt_break_wait.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    steps = [
        # (settings in force, frame sent under them, new settings applied mid-frame)
        (ch_cfg(**pattern(0x55)), dict(data=0x55),
         ch_cfg(data_bits=7, parity=PAR_EVEN, **pattern(0x2A))),
        (None, dict(data=0x2A, data_bits=7, parity=PAR_EVEN),
         ch_cfg(data_bits=9, parity=PAR_ODD, two_stop=1, **pattern(0x1A5))),
        (None, dict(data=0x1A5, data_bits=9, parity=PAR_ODD, stop_bits=2),
         ch_cfg(data_bits=5, **pattern(0x15), trig_break_en=1)),
        (None, dict(data=0x15, data_bits=5), ch_cfg(data_bits=6, two_stop=1, **pattern(0x3F))),
        (None, dict(data=0x3F, data_bits=6, stop_bits=2),
         ch_cfg(baud_inc=baud_inc_for(SLOW_BAUD, OVERSAMPLE, acc_w=ACC_W), **pattern(0x66))),
        # the rate itself changes only at the idle point
        (None, dict(data=0x66, baud=SLOW_BAUD), ch_cfg(**pattern(0x55))),
        (None, dict(data=0x55), None),
    ]
    await bench.apply(steps[0][0])
    await bench.idle(1)
    midframe = []
    for index, (_, frame, new_cfg) in enumerate(steps):
        sender = cocotb.start_soon(bench.send(**frame))
        if new_cfg is not None:
            # in the data bits, or in the second stop bit for two-stop frames
            bits = frame.get("data_bits", 8) + (frame.get("parity", 0) != 0)
            at_bit = bits + 2.4 if frame.get("stop_bits", 1) == 2 else 3
            bit_cycles = BIT_CYCLES * BAUD // frame.get("baud", BAUD)
            await bench.cycles(int(at_bit * bit_cycles))
            midframe.append(await bench.apply(new_cfg))
        await sender
        await bench.idle()
    # an apply during a break, after its stop position: adopted at once
    await bench.apply(ch_cfg(data_bits=5, trig_break_en=1))
    await bench.idle(1)
    breaker = cocotb.start_soon(bench.send_break(20))
    await bench.cycles(12 * BIT_CYCLES)
    in_break = await bench.apply(ch_cfg(**pattern(0x55)))
    await breaker
    await bench.idle(2)
    await bench.send(0x55)
    await bench.idle(1)
    await bench.send(0x66)
    frames, model = await bench.finish_and_check("midframe")
    # every mid-frame apply waited for the idle point
    for apply_cycle in midframe:
        adopt = next(c for c in model.adopt_cycles if c > apply_cycle)
        assert adopt > apply_cycle + 1, "model: a mid-frame apply was adopted at once"
    assert [f.data for f in frames[:7]] == [0x55, 0x2A, 0x1A5, 0x15, 0x3F, 0x66, 0x55]
    assert all(hit_of(f) for f in frames[:7]), "model: a frame under its own pattern missed"
    assert [f.data for f in frames[-2:]] == [0x55, 0x66] and not hit_of(frames[-1])
    assert in_break + 1 in model.adopt_cycles, "model: apply in a break not adopted at once"
    assert model.engine.state_at(in_break + 1) == BREAK_WAIT, "model: apply not in BREAK_WAIT"
    assert [f.brk for f in frames[-3:]] == [1, 0, 0], "model: not one break record"
    dut._log.info("cover: cp_cfg_apply_midframe")
    dut._log.info("cover: cp_cfg_adopt_break_wait")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_apply_twice(dut):
    """Two applies before adoption (during a frame): the latest wins. An
    apply in the adoption cycle keeps the flag set and the channel adopts
    the newer copy at the next cycle. Cover: cp_cfg_apply_twice.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    await bench.apply(ch_cfg(**pattern(0x33)))
    await bench.idle(1)
    sender = cocotb.start_soon(bench.send(0x33))
    await bench.cycles(2 * BIT_CYCLES)
    await bench.apply(ch_cfg(data_bits=6, **pattern(0x2C)))
    await bench.cycles(2 * BIT_CYCLES)
    await bench.apply(ch_cfg(data_bits=7, parity=PAR_ODD, **pattern(0x4C)))
    await sender
    await bench.idle()
    # 0x4C under 7O1 hits; under the overridden 6-bit setting it could not
    await bench.send(0x4C, data_bits=7, parity=PAR_ODD)
    await bench.idle()
    # idle: apply in cycle a and again in a+1, the adoption cycle
    first = await bench.apply(ch_cfg(data_bits=5, **pattern(0x0A)),
                              ch_cfg(data_bits=9, **pattern(0x1F0)))
    await bench.idle(1)
    await bench.send(0x1F0, data_bits=9)
    frames, model = await bench.finish_and_check("twice")
    assert first + 1 in model.adopt_cycles and first + 2 in model.adopt_cycles, (
        "model: back-to-back adoptions expected")
    assert [hit_of(f) for f in frames] == [1, 1, 1]
    dut._log.info("cover: cp_cfg_apply_twice")


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_adoption_clears_history(dut):
    """A pattern spanning an adoption that changes the settings does not
    match; one spanning an apply of unchanged settings (spec 2.3, also with
    baud_inc bits above ACC_W set, which the clamp clears) does. An
    unchanged apply during the last frame of a pattern is adopted in the
    next cycle (any receiver state) and keeps the compare in flight.
    Cover: cp_match_clear (adoption), cp_cfg_unchanged_history,
    cp_cfg_unchanged_midframe.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    cfg = ch_cfg(**pattern(0x31, 0x32, 0x33))
    other = ch_cfg(idle_gap=1, **pattern(0x31, 0x32, 0x33))
    high_bits = copy.deepcopy(other)
    high_bits.baud_inc |= 1 << ACC_W if ACC_W < 32 else 0
    await bench.apply(cfg)
    await bench.idle(1)
    unchanged = []
    for values, then in (((0x31,), cfg), ((0x32, 0x33), None),
                         ((0x31, 0x32), other), ((0x33,), None),
                         ((0x31,), high_bits), ((0x32, 0x33), None)):
        for value in values:
            await bench.send(value)
        await bench.idle(1)
        if then is not None:
            applied = await bench.apply(then)
            if then is not other:
                unchanged.append(applied)
            await bench.idle(1)
    await bench.send(0x31)
    await bench.send(0x32)
    sender = cocotb.start_soon(bench.send(0x33))
    await bench.cycles(4 * BIT_CYCLES)
    in_frame = await bench.apply(high_bits)
    await sender
    frames, model = await bench.finish_and_check("history")
    assert [hit_of(f) for f in frames] == [0, 0, 1, 0, 0, 0, 0, 0, 1, 0, 0, 1], \
        "model: history not as the spec gives it"
    for applied in unchanged + [in_frame]:
        assert applied + 1 in model.adopt_cycles, "model: unchanged apply not adopted at once"
    assert model.engine.state_at(in_frame + 1) not in (HUNT, BREAK_WAIT, LINE_WAIT), \
        "model: the apply was not inside the frame"
    dut._log.info("cover: cp_match_clear (adoption)")
    dut._log.info("cover: cp_cfg_unchanged_history")
    dut._log.info("cover: cp_cfg_unchanged_midframe")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_trigger_kinds(dut):
    """hit_o exactly in the model's stop strobe cycle for pattern, parity,
    framing (first stop) and break triggers, with each enable alone and
    with none; frame.trigger equals the hit. A second-stop framing error
    keeps a pattern hit but clears the history. Cover: cp_match_clear.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    kinds = [dict(), dict(trig_parity_en=1), dict(trig_framing_en=1), dict(trig_break_en=1),
             dict(trig_parity_en=1, trig_framing_en=1, trig_break_en=1)]
    expected = []
    for enables in kinds:
        await bench.apply(ch_cfg(parity=PAR_EVEN, two_stop=1, **pattern(0x5A), **enables))
        await bench.idle(1)
        await bench.send(0x5A, parity=PAR_EVEN, stop_bits=2)           # pattern
        await bench.send(0x5A, parity=PAR_EVEN, stop_bits=2, bad_parity=1)
        await bench.send_bad_stop(0x5A, parity=PAR_EVEN, stop_bits=2, bad_stop=1)
        await bench.send_bad_stop(0x5A, parity=PAR_EVEN, stop_bits=2, bad_stop=2)
        await bench.idle(1)
        await bench.send_break(16)
        await bench.idle(2)
        expected += [1, enables.get("trig_parity_en", 0), enables.get("trig_framing_en", 0),
                     1, enables.get("trig_break_en", 0)]
    # a pattern spanning a second-stop framing error does not match
    await bench.apply(ch_cfg(two_stop=1, **pattern(0x11, 0x22)))
    await bench.idle(1)
    await bench.send(0x11, stop_bits=2)
    await bench.send_bad_stop(0x22, stop_bits=2, bad_stop=2)
    # The line must rise between frames: after a whole low stop bit the
    # receiver takes only a start edge from a high line (spec 4.3, LINE_WAIT).
    await bench.idle(1)
    await bench.send(0x22, stop_bits=2)
    expected += [0, 1, 0]
    frames, _ = await bench.finish_and_check("kinds")
    assert [hit_of(f) for f in frames] == expected, "model disagrees with the scenario"
    kinds_seen = {("parity" if f.parity_err else "break" if f.brk else
                   "framing" if f.framing_err else "good") for f in frames}
    assert kinds_seen == {"good", "parity", "framing", "break"}
    dut._log.info("cover: cp_match_clear (second stop bit)")


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_clamped_settings(dut):
    """Out-of-range fields adopt clamped (spec 2.1): data_bits 12 reads as
    9, 2 as 5, parity 3 as none, pat_len 6 as 4. Cover: cp_match_len_1_4."""
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    await bench.apply(ch_cfg(data_bits=12, parity=3, pat_len=6,
                             pat_byte=[0x101, 0x102, 0x103, 0x104], pat_mask=[FULL_MASK] * 4))
    await bench.idle(1)
    for value in (0x104, 0x101, 0x102, 0x103, 0x104):
        await bench.send(value, data_bits=9)
    await bench.idle(1)
    await bench.apply(ch_cfg(data_bits=2, pat_len=7, pat_byte=[1, 2, 3, 4],
                             pat_mask=[0x1F] * 4))
    await bench.idle(1)
    for value in (1, 2, 3, 4):
        await bench.send(value, data_bits=5)
    frames, _ = await bench.finish_and_check("clamp")
    assert [hit_of(f) for f in frames] == [0, 0, 0, 0, 1, 0, 0, 0, 1]
    assert clamp_ch_cfg(ch_cfg(data_bits=12)).data_bits == 9
    dut._log.info("cover: cp_match_len_1_4 (clamped length)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random(dut):
    """Random formats, patterns, errors, breaks and applies at random
    moments (idle or mid-frame), some of them of the active settings again
    (unchanged: adopted at once, history kept), with capture_i and fire_i
    in random stretches, against the models on a fixed seed.
    Cover: cp_cfg_apply_midframe, cp_cfg_apply_twice, cp_match_clear,
    cp_cfg_unchanged_midframe.
    """
    rng = random.Random("channel-cfg-random")
    bench = ChannelBench(dut)
    capture_map = bytearray(rng.random() < 0.5 for _ in range(200_000 // 64 + 1))
    fire_map = bytearray(rng.random() < 0.7 for _ in range(200_000 // 32 + 1))
    bench.capture_fn = lambda c: capture_map[(c // 64) % len(capture_map)]
    bench.fire_fn = lambda c: fire_map[(c // 32) % len(fire_map)]
    await bench.start()
    await bench.cycles(3)

    def random_cfg():
        data_bits = rng.randint(5, 9)
        alphabet = [rng.getrandbits(data_bits) | 1 for _ in range(2)]
        length = rng.randint(1, 3)
        cfg = ch_cfg(data_bits=data_bits, parity=rng.choice([PAR_NONE, PAR_EVEN, PAR_ODD]),
                     two_stop=rng.getrandbits(1), pat_len=length,
                     pat_byte=[rng.choice(alphabet) for _ in range(4)],
                     pat_mask=[rng.choice([FULL_MASK, rng.getrandbits(9)]) for _ in range(4)],
                     trig_parity_en=rng.getrandbits(1), trig_framing_en=rng.getrandbits(1),
                     trig_break_en=rng.getrandbits(1))
        return cfg, alphabet

    cfg, alphabet = random_cfg()
    await bench.apply(cfg)
    await bench.idle(1)
    active, pending = (cfg, alphabet), None
    midframe = twice = again = 0
    for _ in range(45):
        cfg_now, alphabet_now = active
        fmt = dict(data_bits=cfg_now.data_bits, parity=cfg_now.parity,
                   stop_bits=2 if cfg_now.two_stop else 1)
        roll = rng.random()
        data = rng.choice(alphabet_now)
        if roll < 0.07:
            sender = cocotb.start_soon(bench.send_break(rng.randint(12, 20)))
        elif roll < 0.14 and fmt["parity"] != PAR_NONE:
            sender = cocotb.start_soon(bench.send(data, bad_parity=1, **fmt))
        elif roll < 0.2:
            # The low stop bit sometimes lasts longer than a bit, so that an
            # apply may come while the receiver waits in LINE_WAIT.
            sender = cocotb.start_soon(bench.send_bad_stop(
                data, bad_stop=rng.randint(1, fmt["stop_bits"]),
                low_bits=rng.choice([1, 1, 2.5, 6]), **fmt))
        else:
            sender = cocotb.start_soon(bench.send(data, **fmt))
        if rng.random() < 0.25:
            # an apply somewhere in this frame; maybe a second one too
            await bench.cycles(rng.randint(BIT_CYCLES, 9 * BIT_CYCLES))
            pending = random_cfg()
            await bench.apply(pending[0])
            midframe += 1
            if rng.random() < 0.3:
                await bench.cycles(rng.randint(1, BIT_CYCLES))
                pending = random_cfg()
                await bench.apply(pending[0])
                twice += 1
        elif rng.random() < 0.25:
            # the active settings again, somewhere in this frame
            await bench.cycles(rng.randint(BIT_CYCLES, 9 * BIT_CYCLES))
            await bench.apply(active[0])
            again += 1
        await sender
        await bench.idle(2)
        if pending is not None:
            active, pending = pending, None
    await bench.finish_and_check("random")
    dut._log.info("random: %d applies during frames, %d second applies, %d unchanged",
                  midframe, twice, again)
    if midframe:
        dut._log.info("cover: cp_cfg_apply_midframe (random)")
    if twice:
        dut._log.info("cover: cp_cfg_apply_twice (random)")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_frames_across_arm(dut):
    """An arm's ts_clear_i window (three cycles) while a frame is on the line:
    in its data bits, between its start edge and the filtered start, and in
    its stop bit before the stop sample of a frame that completes the
    pattern. Each such frame gives no record, no hit_o and no history
    change, so the same byte sent again completes the pattern; a window
    ending before a start edge drops nothing. Against the model (frames, hits, adoptions) and the bytes
    sent. Cover: cp_arm_across_frame (channel).
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    await bench.apply(ch_cfg(**pattern(0x31, 0x32)))
    await bench.idle(1)
    # (data, clear this many clocks after the send starts, or before it if
    # negative, or none; dropped). The frame takes 10 bit times of 50 clocks;
    # rx_i's fall reaches the edge register 2 clocks after the send starts
    # and the filtered line about 10 clocks later.
    cases = [(0x31, None, False), (0x32, 4 * BIT_CYCLES + 7, True), (0x32, None, False),
             (0x55, 6, True), (0x31, None, False), (0x32, 9 * BIT_CYCLES + 12, True),
             (0x32, -5, False), (0x31, None, False)]
    clears = []
    for data, offset, _ in cases:
        if offset is not None and offset < 0:
            clears.append(bench.arm_in(-offset))
            await bench.cycles(-offset + 1)
        sender = cocotb.start_soon(bench.send(data))
        await FallingEdge(dut.clk_i)
        if offset is not None and offset > 0:
            # send() wrote the frame at this falling edge: count from there.
            clears.append(bench.arm_in(offset))
        await sender
        await bench.idle(2)
    frames, model = await bench.finish_and_check("across arm")
    kept = [data for data, _, dropped in cases if not dropped]
    lost = [data for data, _, dropped in cases if dropped]
    assert [f.data for _, f in bench.frames] == kept, (
        f"records {[hex(f.data) for _, f in bench.frames]}, sent and kept {[hex(d) for d in kept]}")
    assert [f.data for f in model.dropped] == lost, "model: other frames dropped"
    assert [hit_of(f) for f in frames] == [0, 1, 0, 1, 0], "model: history not as sent"
    # The cases are the ones meant: the second clear between the edge load
    # and the filtered start, the third before the stop sample.
    stale, in_stop = model.dropped[1], model.dropped[2]
    assert stale.edge_cycle <= clears[1] < stale.start_cycle, (clears, stale)
    assert stale.data_done_cycle == stale.strobe_cycle == -1
    assert clears[2] < in_stop.line_done_cycle and in_stop.strobe_cycle == -1, (clears, in_stop)
    assert all(f.edge_cycle > clears[3] + 2 for f in frames[-2:]), "window not before the edge"
    dut._log.info("across arm: clears in cycles %s, %d frames dropped, %d kept", clears,
                  len(model.dropped), len(frames))
    dut._log.info("cover: cp_arm_across_frame (channel)")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_adopt_in_break_and_line_wait(dut):
    """Adoption at every idle point (spec 2.3): an apply while the receiver
    waits in BREAK_WAIT (line held low long after a break) and one while it
    waits in LINE_WAIT (a low stop bit held for several bit times) are
    adopted in the cycle after the apply; neither creates a record, the
    break gives one record, the framing error one, and the frames after the
    line idles decode under the new format. Cover: cp_cfg_adopt_break_wait,
    cp_cfg_adopt_line_wait.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    await bench.apply(ch_cfg(trig_break_en=1, trig_framing_en=1))
    await bench.idle(1)
    # Break held 30 bit times; apply 7E2 in the middle of the low stretch.
    breaker = cocotb.start_soon(bench.send_levels([0] * 30 + [1]))
    await bench.cycles(20 * BIT_CYCLES)
    in_break = await bench.apply(ch_cfg(data_bits=7, parity=PAR_EVEN, two_stop=1,
                                        trig_framing_en=1, **pattern(0x2B)))
    await breaker
    await bench.idle(2)
    await bench.send(0x2B, data_bits=7, parity=PAR_EVEN, stop_bits=2)
    await bench.idle(1)
    # A low second stop bit held 6 bit times: LINE_WAIT; apply 9N1 in it.
    sender = cocotb.start_soon(bench.send_bad_stop(0x15, data_bits=7, parity=PAR_EVEN,
                                                   stop_bits=2, bad_stop=2, low_bits=6))
    await bench.cycles(14 * BIT_CYCLES)
    in_line_wait = await bench.apply(ch_cfg(data_bits=9, **pattern(0x1C3)))
    await sender
    await bench.idle(1)
    await bench.send(0x1C3, data_bits=9)
    await bench.send(0x0F0, data_bits=9)
    frames, model = await bench.finish_and_check("break and line wait")
    for applied, state in ((in_break, BREAK_WAIT), (in_line_wait, LINE_WAIT)):
        assert applied + 1 in model.adopt_cycles, f"model: apply in cycle {applied} deferred"
        assert model.engine.state_at(applied + 1) == state, "model: apply not where meant"
    got = [(f.data, f.parity_err, f.framing_err, f.brk) for f in frames]
    assert got == [(0, 0, 0, 1), (0x2B, 0, 0, 0), (0x15, 0, 1, 0), (0x1C3, 0, 0, 0),
                   (0x0F0, 0, 0, 0)], f"model: frames {got}"
    # a second-stop framing error fires no trigger (spec 5.1)
    assert [hit_of(f) for f in frames] == [1, 1, 0, 1, 0]
    dut._log.info("cover: cp_cfg_adopt_break_wait")
    dut._log.info("cover: cp_cfg_adopt_line_wait")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_adopt_and_start_same_cycle(dut):
    """Adoption wins over a start (spec 2.3): applies swept one clock at a
    time across a frame's start edge, alternating between two patterns, so
    that some adoption falls in the cycle in which HUNT first sees the
    filtered line low; the frame then starts in the next cycle under the new
    settings, keeps its timestamp and matches the new pattern. An unchanged
    apply in that cycle does not hold the start. Against the model, cycle
    for cycle. Cover: cp_cfg_adopt_start_cycle.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    first, second = ch_cfg(**pattern(0x41)), ch_cfg(**pattern(0x42))
    await bench.apply(first)
    await bench.idle(1)
    current = first
    for offset in range(0, 30):
        for unchanged in (False, True):
            new = current if unchanged else (second if current is first else first)
            value = 0x41 if new is first else 0x42
            sender = cocotb.start_soon(bench.send(value))
            await bench.cycles(offset)
            await bench.apply(new)
            current = new
            await sender
            await bench.idle(2)
    frames, model = await bench.finish_and_check("adopt and start")
    falls = [cycle for cycle, level in model.line_changes if level == 0]
    held = [c for c, changed in zip(model.adopt_cycles, model.adopt_changed)
            if changed and c in falls]
    passed = [c for c, changed in zip(model.adopt_cycles, model.adopt_changed)
              if not changed and c in falls]
    starts = {f.start_cycle for f in frames}
    assert held, "no changing adoption met the first cycle of a low filtered line"
    assert all(c + 1 in starts for c in held), "model: held start not in the next cycle"
    assert passed and all(c in starts for c in passed), "model: unchanged adoption held a start"
    by_start = {f.start_cycle: f for f in frames}
    assert all(hit_of(by_start[c + 1]) for c in held), \
        "model: a held frame did not run under the new pattern"
    dut._log.info("adoption in a start cycle: %d held (changing), %d passed (unchanged)",
                  len(held), len(passed))
    dut._log.info("cover: cp_cfg_adopt_start_cycle")


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_disable_and_zero_increment(dut):
    """A channel disabled while its line is held low adopts at once and
    gives no record, then nothing while the line is low or when frames come;
    enabled while the line is low it waits in LINE_WAIT and starts on the
    next real start edge. enable with baud_inc 0, or with only bits at and
    above ACC_W set, adopts as disabled (spec 2.1): no frame is received.
    Cover: cp_cfg_disable_low_line, cp_cfg_zero_inc_disabled.
    """
    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    await bench.apply(ch_cfg(trig_break_en=1))
    await bench.idle(1)
    await bench.send(0x11)
    # Line low (a break): disable in the middle of it, still low afterwards.
    bench.dut.rx_i.value = 0
    await bench.cycles(30 * BIT_CYCLES)
    off = await bench.apply(ch_cfg(enable=0, trig_break_en=1))
    await bench.cycles(10 * BIT_CYCLES)
    bench.dut.rx_i.value = 1
    await bench.idle(2)
    await bench.send(0x22)
    # Enabled while the line is low: the low stretch gives no frame.
    bench.dut.rx_i.value = 0
    await bench.cycles(5 * BIT_CYCLES + 7)
    on_low = await bench.apply(ch_cfg(trig_break_en=1))
    await bench.cycles(20 * BIT_CYCLES)
    bench.dut.rx_i.value = 1
    await bench.idle(2)
    await bench.send(0x33)
    await bench.idle(1)
    # Zero increments: disabled; frames sent are not received.
    zero_applies = []
    for inc in (0, 1 << ACC_W if ACC_W < 32 else 0, (1 << 31) | (1 << ACC_W) if ACC_W < 31 else 0):
        zero_applies.append(await bench.apply(ch_cfg(baud_inc=inc)))
        await bench.idle(1)
        await bench.send(0x44)
        await bench.idle(1)
    await bench.apply(ch_cfg())
    await bench.idle(1)
    await bench.send(0x55)
    frames, model = await bench.finish_and_check("disable")
    assert off + 1 in model.adopt_cycles and on_low + 1 in model.adopt_cycles
    assert model.engine.state_at(on_low + 2) == LINE_WAIT, "model: enabled on a low line"
    got = [(f.data, f.brk) for f in frames]
    assert got == [(0x11, 0), (0, 1), (0x33, 0), (0x55, 0)], f"model: frames {got}"
    for applied in zero_applies:
        assert clamp_ch_cfg(ch_cfg(baud_inc=0)).enable == 0
        assert applied + 1 in model.adopt_cycles
    dut._log.info("cover: cp_cfg_disable_low_line")
    dut._log.info("cover: cp_cfg_zero_inc_disabled")


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_capture_and_inflight(dut):
    """capt and inflight (spec 4.5, 7.3) and the trigger field = hit & fire
    (spec 12): capture_i and fire_i in random stretches, frame_ready_i with
    random grant delays of up to three cycles; one- and two-stop frames,
    pattern hits, errors and breaks. frame.capt, frame.trigger, hit_o
    (ungated) and inflight_o against the model in every cycle; a two-stop
    frame whose strobe came with capture high keeps capt when capture falls
    before its second stop bit. Cover: cp_rx_capt, cp_rx_inflight.
    """
    rng = random.Random("channel-cfg-capture-inflight")
    bench = ChannelBench(dut)
    capture_runs = []
    level, cycle = 0, 0
    while cycle < 400_000:
        length = rng.choice([3, 20, 30, 45, 200, 700])
        capture_runs.append((cycle, cycle + length, level))
        cycle += length
        level ^= 1
    capture_map = bytearray(400_000)
    for begin, end, value in capture_runs:
        capture_map[begin:end] = bytes([value]) * (end - begin)
    fire_map = bytearray(rng.random() < 0.6 for _ in range(400_000))
    ready_map = bytearray(400_000)
    low = 0
    for index in range(400_000):
        ready_map[index] = int(low >= 3 or rng.random() < 0.4)
        low = 0 if ready_map[index] else low + 1
    bench.capture_fn = lambda c: capture_map[c] if 0 <= c < len(capture_map) else 0
    bench.fire_fn = lambda c: fire_map[c] if 0 <= c < len(fire_map) else 1
    bench.ready_fn = lambda c: ready_map[c] if 0 <= c < len(ready_map) else 1
    await bench.start()
    await bench.cycles(3)
    for two_stop in (0, 1):
        await bench.apply(ch_cfg(two_stop=two_stop, parity=PAR_EVEN, trig_parity_en=1,
                                 trig_framing_en=1, trig_break_en=1, **pattern(0x5A)))
        await bench.idle(1)
        for _ in range(40):
            roll = rng.random()
            stop_bits = 1 + two_stop
            if roll < 0.1:
                await bench.send_break(14)
                await bench.idle(2)
            elif roll < 0.2:
                await bench.send(rng.getrandbits(8), parity=PAR_EVEN, stop_bits=stop_bits,
                                 bad_parity=1)
            elif roll < 0.3:
                await bench.send_bad_stop(rng.getrandbits(8) | 1, parity=PAR_EVEN,
                                          stop_bits=stop_bits, bad_stop=rng.randint(1, stop_bits))
                await bench.idle(1)
            else:
                await bench.send(rng.choice([0x5A, rng.getrandbits(8)]), parity=PAR_EVEN,
                                 stop_bits=stop_bits)
            if rng.random() < 0.3:
                await bench.cycles(rng.randint(1, 3 * BIT_CYCLES))
    frames, _ = await bench.finish_and_check("capture and inflight")
    captured = [f for f in frames if f.capt]
    assert captured and len(captured) < len(frames), "capture stretches did not vary"
    gated = [f for f in frames if f.hit and not f.trigger]
    assert gated and any(f.trigger for f in frames), "fire did not gate some hit"
    kept = [f for f in captured if f.cfg.two_stop and not capture_map[f.done_cycle]]
    dut._log.info("capture: %d of %d frames captured, %d hits not fired, %d two-stop frames "
                  "kept capt past a fall of capture", len(captured), len(frames), len(gated),
                  len(kept))
    assert kept, "no two-stop frame saw capture fall between its stop bits"
    dut._log.info("cover: cp_rx_capt")
    dut._log.info("cover: cp_rx_inflight")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_first_edge_after_enable(dut):
    """The first start edge after an enable (spec 4.4, 2.1): a channel with no
    ticks (the reset configuration from reset, later the reset configuration
    again or an enable with a zero increment, both disabled) sees falling
    edges on rx_i, then an arm, then an enable and a frame whose start edge
    comes 0 to about 4 ticks after the enable's first tick, one clock later
    per round. edge_lock is 0 after every disabled cycle, so every frame is
    kept and its timestamp is its own start edge, not an edge of the
    disabled traffic made stale by the arm. Against the model, the bytes
    sent and the rx_i fall of each frame; the rounds must put 0, 1 and 2
    high tick samples before the start edge.
    """
    from model.rx_model import tick_cycles

    bench = ChannelBench(dut)
    await bench.start()
    await bench.cycles(3)
    enabled = ch_cfg()
    tick_period = (1 << ACC_W) / BAUD_INC
    offsets = range(0, int(4 * tick_period) + 4)
    rounds = []     # (enable apply cycle, first rx_i edge of the frame's send, data)
    for offset in offsets:
        if offset:
            await bench.apply(ChCfg() if offset % 2 else ch_cfg(baud_inc=0))
            await bench.cycles(5)
        # Disabled traffic: bit-time levels, then pulses of one to three clocks.
        await bench.send_levels([0, 1, 0, 0, 1, 0, 1, 1, 0, 1])
        for width in (1, 3, 2):
            dut.rx_i.value = 0
            await bench.cycles(width)
            dut.rx_i.value = 1
            await bench.cycles(17)
        bench.arm_in(5)
        await bench.cycles(12)
        # The enable is taken at the next rising edge; the frame's start
        # bit is driven offset + 1 falling edges later.
        bench.apply_queue.append(copy.deepcopy(enabled))
        await bench.cycles(offset)
        data = (0x35 + 29 * offset) & 0xFF
        sent_from = bench.cycle + 1
        await bench.send_levels([0] + [(data >> bit) & 1 for bit in range(8)] + [1])
        rounds.append((bench.apply_cycles[-1], sent_from, data))
        await bench.idle(2)
    frames, model = await bench.finish_and_check("first edge after enable")
    sent = [data for _, _, data in rounds]
    assert [f.data for _, f in bench.frames] == sent, (
        f"records {[hex(f.data) for _, f in bench.frames]}, sent {[hex(d) for d in sent]}")
    assert not model.dropped, f"model: frames dropped {model.dropped}"
    # The increment of each adopted copy from the cycle after its adoption.
    schedule = []
    for cycle in model.adopt_cycles:
        cfg = [c for pending_from, c in bench.cfg_log if pending_from <= cycle][-1]
        schedule.append((cycle + 1, clamp_ch_cfg(cfg, ACC_W).baud_inc))
    ticks = tick_cycles(schedule, bench.cycle, acc_w=ACC_W)
    falls = [cycle for cycle, level in bench.transitions() if level == 0]
    highs = []
    for (applied, sent_from, data), (_, got) in zip(rounds, bench.frames):
        adopted = applied + 1
        assert adopted in model.adopt_cycles, f"enable applied in cycle {applied} not adopted"
        fall = min(c for c in falls if c >= sent_from)
        # sync_i falls one cycle after rx_i is sampled low; ts_i is cycle + 1
        sync_fall = fall + 1
        assert got.ts == sync_fall + 1, (
            f"frame {data:#x}: ts {got.ts}, its start edge has {sync_fall + 1} "
            f"(enable adopted in cycle {adopted})")
        highs.append(sum(1 for t in ticks if adopted < t < sync_fall))
    dut._log.info("first edge after enable: high tick samples before each start edge %s",
                  highs)
    for count in (0, 1, 2):
        assert count in highs, f"no start edge after {count} high tick samples: {highs}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_start_right_after_enable(dut):
    """A start edge right after an enable, on a line already low (spec 4.3,
    4.4): from the reset configuration, an enable at 3,000,000 / 2^24 of a
    tick per clock is adopted in cycle 3; rx_i is sampled low from cycle 2,
    high from 10 and low again from 13, the frame's start bit. The high run
    covers no tick sample, so the filter's count is one short of saturation
    at the start edge (low tick samples at 10, 16 and 21). edge_lock is 0
    after the disabled cycles, the edge register takes the fall of cycle 13
    (sync_i in 14) and its first low tick sample, 16, resets the age; the
    filter flips on tick 21 and the frame starts in cycle 22 with the age
    at 1. At OVERSAMPLE 8 that is a lead of -1: tcnt starts at 7 and wraps,
    and the samples are placed for the edge. At every variant the frame is
    checked against the model, the byte sent and its own start edge; at 8x
    its lead and the ticks of the example are checked too.
    """
    from model.rx_model import tick_cycles

    bench = ChannelBench(dut)
    await bench.start()
    baud_inc = (3_000_000 << ACC_W) >> 24
    enabled = ch_cfg(baud_inc=baud_inc)
    bit_cycles = OVERSAMPLE * (1 << ACC_W) / baud_inc
    data = 0xA5
    enable_adopt, low_from, high_from, start_from = 3, 2, 10, 13

    async def drive(cycle, level):
        """rx_i at ``level`` as sampled by the rising edge of ``cycle``."""
        while bench.cycle < cycle - 1:
            await FallingEdge(dut.clk_i)
        assert bench.cycle == cycle - 1, f"cycle {cycle} already passed ({bench.cycle})"
        dut.rx_i.value = level

    await drive(low_from, 0)
    # Taken at the next rising edge (low_from): pending and adopted in the one after.
    bench.apply_queue.append(copy.deepcopy(enabled))
    await drive(high_from, 1)
    await drive(start_from, 0)
    levels = [(data >> bit) & 1 for bit in range(8)] + [1]
    for position, level in enumerate(levels, start=1):
        await drive(start_from + round(position * bit_cycles), level)
    await bench.cycles(int(3 * bit_cycles))
    frames, model = await bench.finish_and_check("start right after enable")
    assert bench.transitions()[:3] == [(low_from, 0), (high_from, 1), (start_from, 0)], (
        f"rx_i changes {bench.transitions()[:3]}")
    assert model.adopt_cycles == [enable_adopt], f"adoptions {model.adopt_cycles}"
    assert [f.data for _, f in bench.frames] == [data], (
        f"records {[hex(f.data) for _, f in bench.frames]}, sent {data:#x}")
    got = bench.frames[0][1]
    assert not (got.parity_err or got.framing_err or got.brk), f"record {got}"
    # sync_i falls one cycle after rx_i is sampled low; ts_i is cycle + 1
    assert got.ts == start_from + 2, f"ts {got.ts}, the start edge has {start_from + 2}"
    starts = model.starts
    dut._log.info("start right after enable: HUNT->START and lead %s", starts)
    if OVERSAMPLE == 8:
        ticks = tick_cycles([(enable_adopt + 1, baud_inc)], 30, acc_w=ACC_W)
        if ACC_W == 24:
            assert ticks[:3] == [10, 16, 21], f"ticks {ticks[:3]}"
        assert starts == [(22, -1)], f"HUNT->START cycle and lead {starts}, expected (22, -1)"
        dut._log.info("cover: cp_rx_negative_lead")
    else:
        assert [cycle for cycle, _ in starts] == [22], f"HUNT->START cycles {starts}"


# ------------------------------------ adoption against no adoption, at 8x
# One run of a line without applies and one of the same line with changing
# applies: at OVERSAMPLE 8 a start that a changing adoption defers is placed
# in its adoption cycle and its ticks are counted on (spec 2.3, 4.3 HUNT,
# "Deferred start"), so the two runs give the same records, and both give
# the bytes sent (target 3 at 8x: one pulse under two ticks per frame).
VARIANT = os.environ.get("OT_TEST_VARIANT", "os16")
ADOPT_DIFF_VARIANT = "adopt_diff_os8"
# Tick periods in clocks: two (the shortest at which target 3 holds at 8x,
# spec 3), 2.1 to 3.1, at which the cycle after one, two or three adoption
# cycles holds a tick at changing phases, and 8.02, where it never does.
ADOPT_DIFF_PERIODS = (2.0, 2.1, 2.5, 3.1, 8.02)
ADOPT_DIFF_FRAMES = 2000
# Idle gaps are sent under 1.2 bit times or over 4, so that with idle_gap 2
# each frame's gap flag follows from the line alone.
ADOPT_DIFF_IDLE_GAP = 2
ADOPT_DIFF_APPLY_BASE = 2       # the cycle of the first apply: enable and rate


def registered_in(*variants, **kwargs):
    """Register the test in the named variants only."""
    def wrap(function):
        return cocotb.test(**kwargs)(function) if VARIANT in variants else function
    return wrap


class AdoptDiffPlan:
    """One tick period's line and applies, in ps and cycles after edge 0 (the
    first rising edge after reset release): ``count`` random 8N1 frames, each
    with one inverting pulse of 1 to ceil(2P) clock samples (a pulse under
    two ticks, spec 4.2) strictly inside its start bit or one data bit, idle
    gaps of none, under 1.2 or over 4 bit times; and the applies of the run
    that has them, in runs of one, two or three consecutive cycles,
    concentrated on the cycles around each frame's start."""

    CLK_PS = CLK_NS * 1000

    def __init__(self, period, count, seed):
        rng = random.Random(seed)
        self.period = period
        self.baud_inc = round((1 << ACC_W) / period)
        tick_period = (1 << ACC_W) / self.baud_inc
        bit_ps = OVERSAMPLE * tick_period * self.CLK_PS
        limit = math.ceil(2 * tick_period)
        self.events = []        # (ps after edge 0, rx_i level)
        self.frames = []        # the bytes sent and what their records must hold
        start_ps = self.off_clock(6 * bit_ps + rng.randint(0, self.CLK_PS))
        gap_before = 1          # the idle line after reset is long
        for index in range(count):
            data = rng.getrandbits(8)
            levels = [0] + [(data >> k) & 1 for k in range(8)] + [1]
            edges = [self.off_clock(start_ps + m * bit_ps) for m in range(11)]
            sync = [self.cycle_of(t) + 1 for t in edges]
            self.events += list(zip(edges[:10], levels))
            position = 0 if rng.random() < 0.5 else rng.randint(1, 8)
            length = rng.randint(1, limit)
            # a clean clock sample after the bit's edge and before the next
            first = rng.randint(sync[position] + 1, sync[position + 1] - length - 1)
            for cycle, level in ((first, 1 - levels[position]),
                                 (first + length, levels[position])):
                # sampled first by the rising edge of the cycle before
                self.events.append(((cycle - 1) * self.CLK_PS - self.CLK_PS // 2, level))
            # sync_i falls in the cycle after rx_i is sampled low; ts_i is cycle + 1
            expected = Frame(ts=sync[0] + 1, data=data, trigger=1, gap=gap_before)
            self.frames.append(dict(data=data, sync_edge=sync[0], expected=expected,
                                    pulse=(position, first, length)))
            roll = rng.random()
            if roll < 0.35:
                gap_bits, gap_before = 0.0, 0
            elif roll < 0.7:
                gap_bits, gap_before = rng.uniform(0.0, 1.2), 0
            else:
                gap_bits, gap_before = rng.uniform(4.0, 6.0), 1
            start_ps = self.off_clock(edges[10] + gap_bits * bit_ps)
        self.events.sort()
        self.end_cycle = self.cycle_of(start_ps) + round(4 * OVERSAMPLE * tick_period)
        # Applies, in runs of one to three (adoption cycles s .. s + n - 1):
        # mostly such that one of them is the cycle after the start edge's
        # third to ninth tick, where a start is due (the filter's flip on a
        # clean line, later behind a pulse in the start bit or for a long
        # start, spec 4.2, 4.3); else from two ticks before the start edge
        # to eleven after it, and sometimes anywhere in the frame. The ticks
        # are the generator's (spec 3), its increment from the cycle after
        # the enabling adoption.
        ticks = tick_cycles([(ADOPT_DIFF_APPLY_BASE + 2, self.baud_inc)], self.end_cycle,
                            acc_w=ACC_W)
        apply_cycles = set()
        spans = [f["sync_edge"] for f in self.frames] + [self.end_cycle]
        for index, frame in enumerate(self.frames):
            edge = frame["sync_edge"]
            first_tick = bisect.bisect_left(ticks, edge)
            runs = []
            roll = rng.random()
            if roll < 0.6:
                due = ticks[first_tick + rng.randint(2, 8)] + 1
                length = rng.randint(1, 3)
                runs.append((due - rng.randint(0, length - 1), length))
            elif roll < 0.9:
                runs.append((rng.randint(edge - round(2 * tick_period),
                                         edge + round(11 * tick_period)), rng.randint(1, 3)))
            if rng.random() < 0.2:
                runs.append((rng.randint(edge, spans[index + 1] - 1), rng.randint(1, 3)))
            for adopt, length in runs:
                apply_cycles.update(range(adopt - 1, adopt - 1 + length))
        self.apply_cycles = sorted(apply_cycles)

    def cfg(self, pat_byte):
        """The settings of both runs, but for the pattern byte: mask 0, so
        every frame matches whatever the byte (spec 5.1)."""
        return ch_cfg(baud_inc=self.baud_inc, idle_gap=ADOPT_DIFF_IDLE_GAP, pat_len=1,
                      pat_byte=[pat_byte, 0, 0, 0], pat_mask=[0, 0, 0, 0])

    def applies(self, with_changes):
        """(cycle, cfg) of every apply of a run: the first one enables the
        channel; the others change the pattern byte each time."""
        out = [(ADOPT_DIFF_APPLY_BASE, self.cfg(0))]
        if with_changes:
            out += [(cycle, self.cfg(1 + index % 255))
                    for index, cycle in enumerate(self.apply_cycles)]
        return out

    def cycle_of(self, time_ps):
        """The cycle whose rising edge first samples a change made at time_ps."""
        return -(-int(time_ps) // self.CLK_PS)

    def off_clock(self, time_ps):
        """At least 1 ns clear of every clock edge: the pulses change on the
        falling edges."""
        time_ps = int(round(time_ps))
        half = self.CLK_PS // 2
        into = time_ps % half
        if into < 1000:
            time_ps += 1000 - into
        elif into > half - 1000:
            time_ps += half + 1000 - into
        return time_ps


class AdoptDiffRun:
    """One run of a plan from a reset: the line, pend_i / pend_cfg_i as
    ot_cfg_shadow drives them (an apply in cycle a sets the flag from a + 1,
    an adoption without an apply in its cycle clears it), every adopt_o and
    every record (frame_ready_i high: the packer takes each at once)."""

    def __init__(self, dut, plan, with_changes):
        self.dut, self.plan = dut, plan
        self.applies = dict(plan.applies(with_changes))
        self.adopts, self.records, self.errors = [], [], []

    def now_ps(self):
        return round(get_sim_time("ps"))

    def cycle_now(self):
        return (self.now_ps() - self.edge0_ps) // AdoptDiffPlan.CLK_PS

    async def run(self):
        await reset_idle(self.dut)
        self.edge0_ps = self.now_ps() + AdoptDiffPlan.CLK_PS // 2
        tasks = [cocotb.start_soon(self._line()), cocotb.start_soon(self._shadow()),
                 cocotb.start_soon(self._records())]
        end_ps = self.edge0_ps + self.plan.end_cycle * AdoptDiffPlan.CLK_PS
        await Timer(end_ps - self.now_ps(), unit="ps")
        for task in tasks[:2]:
            if not task.done():
                self.errors.append("the line or the applies had not ended by the end of the run")
            task.cancel()
        tasks[2].cancel()
        return self

    async def _line(self):
        for time_ps, level in self.plan.events:
            wait = self.edge0_ps + time_ps - self.now_ps()
            if wait > 0:
                await Timer(wait, unit="ps")
            self.dut.rx_i.value = level

    async def _shadow(self):
        dut, clk_ps = self.dut, AdoptDiffPlan.CLK_PS
        queue = sorted(self.applies)
        index, pend, adopted, cycle = 0, False, False, None
        while index < len(queue) or pend:
            if not pend:
                # on to the first cycle of the flag: the rising edge after the apply
                wait = self.edge0_ps + queue[index] * clk_ps + clk_ps // 2 - self.now_ps()
                if wait > 0:
                    await Timer(wait, unit="ps")
                await RisingEdge(dut.clk_i)
                cycle = queue[index] + 1
            else:
                await RisingEdge(dut.clk_i)
                cycle += 1
            if self.cycle_now() != cycle:
                self.errors.append(f"apply driver in cycle {self.cycle_now()}, expected {cycle}")
                return
            if index < len(queue) and queue[index] == cycle - 1:
                dut.pend_cfg_i.value = self.applies[queue[index]].pack()
                dut.pend_i.value = 1
                pend, index = True, index + 1
            elif adopted:
                dut.pend_i.value = 0
                pend = False
                continue
            await FallingEdge(dut.clk_i)
            adopted = bool(int(dut.adopt_o.value))
            if adopted:
                self.adopts.append(cycle)

    async def _records(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.frame_valid_o)
            await ReadOnly()
            self.records.append((self.cycle_now(), Frame.unpack(int(dut.frame_o.value))))

    def by_frame(self):
        """(cycle valid, record) of each frame sent: the records stamped from
        its start edge on sync_i to the next frame's. (A frame placed late by
        a pulse in its start bit can complete after the next start edge.)"""
        starts = [frame["sync_edge"] for frame in self.plan.frames]
        out = [[] for _ in starts]
        for cycle, record in self.records:
            out[max(bisect.bisect_right(starts, record.ts - 1) - 1, 0)].append((cycle, record))
        return out


@registered_in(ADOPT_DIFF_VARIANT, timeout_time=900, timeout_unit="sec")
async def test_adoption_keeps_frames_os8(dut):
    """Spec 2.3 and 4.3 (HUNT, "Deferred start") at OVERSAMPLE 8, ACC_W 32:
    for each tick period of ADOPT_DIFF_PERIODS, ADOPT_DIFF_FRAMES random 8N1
    frames with one pulse under two ticks each, in the start bit or a data
    bit (AdoptDiffPlan), are sent twice from a reset on the same line: once
    with the enabling apply alone, once with changing applies (the pattern
    byte, mask 0) in runs of one to three cycles around the frames' starts.
    Every record of both runs must be the byte sent, without error flags,
    with its trigger bit, its gap flag and the timestamp of its own start
    edge (spec 4.4), and the two runs must give the same records in the same
    cycles. Reports per period the frames not as sent in each run and the
    frames that differ between the runs.
    """
    assert OVERSAMPLE == 8 and ACC_W == 32, f"variant built at {OVERSAMPLE}x, ACC_W {ACC_W}"
    Clock(dut.clk_i, CLK_NS, unit="ns").start(start_high=False)
    failures = []
    for period in ADOPT_DIFF_PERIODS:
        plan = AdoptDiffPlan(period, ADOPT_DIFF_FRAMES, f"adoption-keeps-frames-os8-{period}")
        plain = await AdoptDiffRun(dut, plan, with_changes=False).run()
        changed = await AdoptDiffRun(dut, plan, with_changes=True).run()
        label = f"period {period} (baud_inc {plan.baud_inc})"
        for run in (plain, changed):
            failures += [f"{label}: {error}" for error in run.errors]
        want = [[frame["expected"]] for frame in plan.frames]
        got_plain = [[record for _, record in got] for got in plain.by_frame()]
        got_changed = [[record for _, record in got] for got in changed.by_frame()]
        plain_bad = [i for i, got in enumerate(got_plain) if got != want[i]]
        changed_bad = [i for i, got in enumerate(got_changed) if got != want[i]]
        differ = [i for i, (a, b) in enumerate(zip(got_plain, got_changed)) if a != b]
        moved = [i for i, (a, b) in enumerate(zip(plain.by_frame(), changed.by_frame()))
                 if [c for c, _ in a] != [c for c, _ in b]]
        changing = [c for c in changed.adopts if c > ADOPT_DIFF_APPLY_BASE + 1]
        tick_period = (1 << ACC_W) / plan.baud_inc
        edges = [f["sync_edge"] for f in plan.frames]
        near = sum(c - edges[bisect.bisect_right(edges, c) - 1] <= 11 * tick_period
                   for c in changing if c >= edges[0])
        dut._log.info("%s: %d frames, %d pulses in start bits; %d applies, %d changing "
                      "adoptions (%d within eleven ticks of a start edge); not as sent: %d "
                      "without applies, %d with; records that differ between the runs: %d, "
                      "completed in other cycles: %d", label, len(plan.frames),
                      sum(f["pulse"][0] == 0 for f in plan.frames), len(plan.apply_cycles),
                      len(changing), near, len(plain_bad), len(changed_bad), len(differ),
                      len(moved))
        for name, bad, got in (("without applies", plain_bad, got_plain),
                               ("with applies", changed_bad, got_changed)):
            for i in bad[:3]:
                frame = plan.frames[i]
                dut._log.warning("%s, %s: frame %d sent %#04x (start edge on sync_i in cycle "
                                 "%d, pulse (bit position, first cycle, samples) %s): records "
                                 "%s, expected %s", label, name, i, frame["data"],
                                 frame["sync_edge"], frame["pulse"], got[i], frame["expected"])
        for i in differ[:3]:
            frame = plan.frames[i]
            window = [c for c in changing if frame["sync_edge"] - 20 <= c
                      <= frame["sync_edge"] + 12 * tick_period]
            dut._log.warning("%s: frame %d differs between the runs: %s without applies, %s "
                             "with (changing adoptions in cycles %s; start edge on sync_i in "
                             "cycle %d, pulse %s)", label, i, got_plain[i], got_changed[i],
                             window, frame["sync_edge"], frame["pulse"])
        if plain.adopts != [ADOPT_DIFF_APPLY_BASE + 1]:
            failures.append(f"{label}: adoptions without applies in cycles {plain.adopts[:4]}")
        if plain_bad or changed_bad or differ or moved:
            failures.append(f"{label}: {len(plain_bad)} and {len(changed_bad)} frames not as "
                            f"sent, {len(differ)} records and {len(moved)} completion cycles "
                            f"differ between the runs")
    assert not failures, "; ".join(failures)
