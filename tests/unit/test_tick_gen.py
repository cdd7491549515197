"""Unit test of ot_tick_gen against the phase-accumulator model (spec 3): tick
count over a million clocks, 27/28 spacing, phase continuity, top rate, zero
increment, reset in operation, at ACC_W 24 (default), 16 and 32 (the legal
range's ends). tick_o changes are recorded by value-change triggers, not per
clock; phase_o (the flop acc, spec 12) is compared in every cycle of every
test with spec 3's accumulator, acc(c) = acc(c-1) + baud_inc_i(c-1) modulo
2^ACC_W from its reset value 0, stepped by the increments the test drives.
Cover points: cp_tick_drift, cp_tick_drift_acc_w, cp_tick_consecutive.
"""
BUILD = {
    "toplevel": "ot_tick_gen",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_tick_gen.sv"],
    "parameters": {"ACC_W": 24},
    "variants": [{"name": "default"},
                 {"name": "acc_w16", "parameters": {"ACC_W": 16}},
                 {"name": "acc_w32", "parameters": {"ACC_W": 32}}],
    "timeout_s": 240,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.ot_types import baud_inc_for
from model.rx_model import tick_cycles

ACC_W = int(ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}")).get("ACC_W", 24))
TOP_INC = (1 << ACC_W) - 1
# 115,200 baud x 16 from 50 MHz (spec 3): 618,475 at ACC_W 24, 2,416 at 16,
# 158,329,674 at 32.
NOMINAL_INC = baud_inc_for(115_200, 16, acc_w=ACC_W)
HALF_INC = 1 << (ACC_W - 1)     # from here ticks may come on consecutive cycles
assert NOMINAL_INC == {16: 2_416, 24: 618_475, 32: 158_329_674}.get(ACC_W, NOMINAL_INC)
PERIOD_PS = 20_000
RESET_CYCLES = 4


def now_ps():
    return round(get_sim_time("ps"))


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class TickBench:
    """Reset, increment schedule, tick_o recording and the per-cycle phase_o
    check for one run."""

    def __init__(self, dut):
        self.dut = dut
        self.edge0_ps = None
        self.changes = []         # (cycle, tick_o value from that cycle on)
        self.initial = None
        self.recorder = None
        # baud_inc_i as driven: (cycle, value from that cycle on), cycle -1
        # the reset period before edge 0
        self.incs = []
        self.phase_checker = None
        self.phase_cycles = 0     # cycles whose phase_o matched, all runs
        self.phase_error = None

    async def start(self, inc_in_reset):
        """Inputs defined and reset held before the clock starts."""
        dut = self.dut
        dut.rst_ni.value = 0
        dut.baud_inc_i.value = inc_in_reset
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        await self.reset(inc_in_reset)

    async def reset(self, inc_in_reset):
        """Reset for RESET_CYCLES edges, released at a falling edge; the next
        rising edge is edge 0 of the new cycle numbering. The phase_o check
        of the run before ends first (and must have passed)."""
        dut = self.dut
        if self.recorder is not None:
            self.recorder.cancel()
            self.recorder = None
        self.stop_phase_check()
        dut.rst_ni.value = 0
        dut.baud_inc_i.value = inc_in_reset
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        assert read_int(dut.tick_o) == 0, "tick_o not 0 in reset"
        assert read_int(dut.phase_o) == 0, "phase_o not 0 in reset"
        dut.rst_ni.value = 1
        self.edge0_ps = now_ps() + PERIOD_PS // 2
        self.changes = []
        self.initial = 0
        self.incs = [(-1, inc_in_reset)]
        self.recorder = cocotb.start_soon(self._record())
        self.phase_checker = cocotb.start_soon(self._check_phase())

    async def _check_phase(self):
        """Spec 3 in every cycle from edge 0: acc resets to 0 and each edge
        adds the increment driven in the cycle before it, modulo 2^ACC_W;
        phase_o is acc. The first mismatch is kept for stop_phase_check."""
        dut = self.dut
        acc, inc, index, cycle = 0, self.incs[0][1], 0, 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            acc = (acc + inc) % (1 << ACC_W)
            got = read_int(dut.phase_o)
            if got != acc:
                self.phase_error = (f"cycle {cycle}: phase_o {got}, spec 3's acc {acc} "
                                    f"(baud_inc_i {inc} in the cycle before)")
                return
            self.phase_cycles += 1
            # the increment of this cycle, added at the next edge
            while index + 1 < len(self.incs) and self.incs[index + 1][0] <= cycle:
                index += 1
                inc = self.incs[index][1]
            cycle += 1

    def stop_phase_check(self):
        """Ends the phase_o check of the run under way; fails on a mismatch."""
        if self.phase_checker is not None:
            self.phase_checker.cancel()
            self.phase_checker = None
        assert self.phase_error is None, f"phase_o: {self.phase_error}"

    def finish(self, label):
        """Ends the last run's phase_o check and logs the cycles compared."""
        self.stop_phase_check()
        assert self.phase_cycles > 0, f"{label}: phase_o never compared"
        self.dut._log.info("%s: phase_o equal to spec 3's acc in %d cycles", label,
                           self.phase_cycles)

    async def _record(self):
        while True:
            await self.dut.tick_o.value_change
            offset = now_ps() - self.edge0_ps
            assert offset % PERIOD_PS == 0, f"tick_o changed off a clock edge at {offset} ps"
            self.changes.append((offset // PERIOD_PS, read_int(self.dut.tick_o)))

    def cycle_now(self):
        return (now_ps() - self.edge0_ps) // PERIOD_PS

    async def set_inc_in_cycle(self, cycle, inc):
        """baud_inc_i holds ``inc`` from ``cycle`` on: written mid-period."""
        target = self.edge0_ps + cycle * PERIOD_PS + PERIOD_PS // 2
        now = now_ps()
        assert target > now, f"cycle {cycle} already passed"
        assert cycle > self.incs[-1][0], f"increment changes out of order at cycle {cycle}"
        # Known to the phase check before the cycle comes.
        self.incs.append((cycle, inc))
        await Timer(target - now, unit="ps")
        self.dut.baud_inc_i.value = inc

    async def run_until(self, end_cycle):
        target = self.edge0_ps + end_cycle * PERIOD_PS + PERIOD_PS // 2
        await Timer(target - now_ps(), unit="ps")

    def ticks(self, end_cycle):
        """Cycles below end_cycle with tick_o high, from the recorded changes."""
        out = []
        level, since = self.initial, 0
        for cycle, value in self.changes + [(end_cycle, None)]:
            if level:
                out.extend(range(since, min(cycle, end_cycle)))
            if value is None or cycle >= end_cycle:
                break
            level, since = value, cycle
        return out


def compare(dut, label, actual, expected):
    if actual != expected:
        first = next((i for i, (a, e) in enumerate(zip(actual, expected)) if a != e),
                     min(len(actual), len(expected)))
        got = actual[first] if first < len(actual) else None
        want = expected[first] if first < len(expected) else None
        raise AssertionError(f"{label}: {len(actual)} ticks, model {len(expected)}; "
                             f"tick #{first} in cycle {got}, model {want}")
    dut._log.info("%s: %d ticks match the model", label, len(actual))


@cocotb.test(timeout_time=45, timeout_unit="ms")
async def drift_over_a_million_clocks(dut):
    """cp_tick_drift (and cp_tick_drift_acc_w at ACC_W 16 and 32): over N >=
    1,000,000 clocks at the 115,200 x 16 increment (618,475 at ACC_W 24) the
    count is floor(N x inc / 2^ACC_W) exactly and every spacing is 27 or 28
    clocks."""
    bench = TickBench(dut)
    await bench.start(NOMINAL_INC)
    total = 1_048_576 + 12_345
    await bench.run_until(total)
    ticks = bench.ticks(total)
    for window in (1_000_000, total, 333_333):
        seen = sum(1 for cycle in ticks if cycle < window)
        expected = window * NOMINAL_INC >> ACC_W
        assert seen == expected, f"{window} clocks: {seen} ticks, expected {expected}"
        dut._log.info("tick count over %d clocks at inc %d: %d = floor(N*inc/2^%d)", window,
                      NOMINAL_INC, seen, ACC_W)
    compare(dut, "every tick cycle", ticks,
            tick_cycles([(-1, NOMINAL_INC)], total, acc_w=ACC_W))
    spacings = {later - earlier for earlier, later in zip(ticks, ticks[1:])}
    assert spacings <= {27, 28}, f"tick spacings {sorted(spacings)}"
    assert ticks[0] == (1 << ACC_W) // NOMINAL_INC, f"first tick in cycle {ticks[0]}"
    dut._log.info("cover: cp_tick_drift")
    if ACC_W != 24:
        dut._log.info("cover: cp_tick_drift_acc_w (ACC_W %d)", ACC_W)
    bench.finish("drift")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def phase_continuity_across_changes(dut):
    """A change of baud_inc keeps acc: the model, which carries acc across the
    change, predicts every tick cycle; random increments at random cycles."""
    rng = random.Random("tick-gen-phase-continuity")
    bench = TickBench(dut)
    await bench.start(NOMINAL_INC)
    schedule = [(-1, NOMINAL_INC)]
    cycle = 0
    for _ in range(40):
        cycle += rng.randint(1, 4000)
        inc = rng.choice([NOMINAL_INC, NOMINAL_INC + 1, NOMINAL_INC * 2, 1, 2,
                          77_777 >> max(0, 24 - ACC_W) << max(0, ACC_W - 24),
                          rng.randint(1, TOP_INC), 1 << (ACC_W - 4), HALF_INC - 1])
        schedule.append((cycle, inc))
        await bench.set_inc_in_cycle(cycle, inc)
    end = cycle + 5000
    await bench.run_until(end)
    compare(dut, "phase continuity", bench.ticks(end), tick_cycles(schedule, end, acc_w=ACC_W))
    bench.finish("phase continuity")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def top_rate_and_consecutive_ticks(dut):
    """cp_tick_consecutive: increments of 2^(ACC_W-1) and above give ticks on
    consecutive cycles; at the top rate one cycle in 2^ACC_W has no tick
    (placed after a short run at a small increment that leaves acc at 1,100)."""
    bench = TickBench(dut)
    await bench.start(100)
    schedule = [(-1, 100), (10, TOP_INC), (3000, HALF_INC), (3500, HALF_INC + 1),
                (6000, 3 << (ACC_W - 2)), (7000, TOP_INC)]
    for cycle, inc in schedule[1:]:
        await bench.set_inc_in_cycle(cycle, inc)
    end = 9000
    await bench.run_until(end)
    ticks = bench.ticks(end)
    compare(dut, "top rate", ticks, tick_cycles(schedule, end, acc_w=ACC_W))
    tick_set = set(ticks)
    gaps = [cycle for cycle in range(12, 3000) if cycle not in tick_set]
    # acc is 1,100 after cycle 10; at the top rate it steps down by one per
    # cycle with a carry, so the one missing tick comes 1,100 cycles later
    # at every ACC_W.
    assert len(gaps) == 1, f"top rate: cycles without a tick {gaps[:5]}"
    assert any(cycle + 1 in tick_set for cycle in ticks), "no consecutive ticks"
    dut._log.info("top rate: one missing tick in cycle %d", gaps[0])
    dut._log.info("cover: cp_tick_consecutive")
    bench.finish("top rate")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def zero_increment_and_reset(dut):
    """baud_inc = 0 from reset gives no tick; a switch to 0 stops ticks at once
    (after a tick already under way); reset in operation clears acc
    (cp_reset_in_operation)."""
    rng = random.Random("tick-gen-zero-and-reset")
    bench = TickBench(dut)
    await bench.start(0)
    await bench.run_until(60_000)
    assert bench.ticks(60_000) == [], "ticks with baud_inc 0 from reset"
    dut._log.info("baud_inc 0: no tick in 60,000 clocks")
    for round_index in range(3):
        inc = rng.randint(1 << (ACC_W - 6), TOP_INC)
        await bench.reset(inc)
        stop = rng.randint(500, 3000)
        await bench.set_inc_in_cycle(stop, 0)
        end = stop + 20_000
        await bench.run_until(end)
        ticks = bench.ticks(end)
        compare(dut, f"switch to 0 (round {round_index})", ticks,
                tick_cycles([(-1, inc), (stop, 0)], end, acc_w=ACC_W))
        assert not [c for c in ticks if c > stop + 1], "tick after baud_inc went to 0"
        # Reset in operation: generator running, asserted mid-period.
        await bench.set_inc_in_cycle(end + 1, rng.randint(1 << (ACC_W - 2), TOP_INC))
        await Timer(rng.randint(500, 900) * 20 + rng.randint(1, 19), unit="ns")
        assert bench.ticks(bench.cycle_now()) != [], "generator did not restart"
    bench.finish("zero increment and reset")
    dut._log.info("cover: cp_reset_in_operation")
