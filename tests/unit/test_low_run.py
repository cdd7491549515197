"""Unit test of ot_low_run (spec 4.6) against a reference written from the
specification's definition: in a cycle n with line_i low, n0 the run's first
cycle, long_o == ((n - n0) * baud_inc >= 2^(ACC_W+1)), computed with Python
integers from the clock samples (never through the unit's tick-count form).
tick_i and phase_i come from a phase accumulator of the test's own, stepped
as spec 3's (acc += inc each cycle modulo 2^ACC_W, tick_i in cycle m the
carry of the addition that gave phase_i in cycle m); line_i from the
stimulus. long_o is compared in every cycle (it is combinational: the value
after the cycle's inputs settle), and so is the receiver model's low-run
measure (LowRun), against the same reference. Cases: every run length from
1 to ceil(2P) + 3 clock samples at every tick phase for tick periods of 2.0
to 54.254 clocks; a period near 2^16 (the longest runs at chosen phases);
the exact boundary (n - n0) * inc == 2^(ACC_W+1) and one over and one under
it; random runs on fixed seeds, also across increment changes (spec 4.6: the
mixed increments); reset in the middle of a run. At ACC_W 16, 24 and 32.
Cover point: cp_low_run_long.
"""
BUILD = {
    "toplevel": "ot_low_run",
    "sources": ["rtl/uart/ot_low_run.sv"],
    "parameters": {"ACC_W": 24},
    "variants": [{"name": "acc_w16", "parameters": {"ACC_W": 16}},
                 {"name": "acc_w24", "parameters": {"ACC_W": 24}},
                 {"name": "acc_w32", "parameters": {"ACC_W": 32}}],
    "timeout_s": 900,
}

import ast
import math
import os
import random
from itertools import accumulate

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.ot_types import baud_inc_for
from model.rx_model import LowRun

ACC_W = int(ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}")).get("ACC_W", 24))
MODULUS = 1 << ACC_W
# Two tick periods in accumulator units: long once the run's clock samples
# span this much (spec 4.6).
TWO_PERIODS = 1 << (ACC_W + 1)
RESET_CYCLES = 4
PERIOD_NS = 20


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def inc_for_period(period):
    return max(1, min(MODULUS - 1, round(MODULUS / period)))


# Tick periods of the run-length sweep, in clocks: the two-clock floor of
# target 3 at 8x (spec 3), fractional periods, an integer one, 8.02 and 9.44
# (not whole numbers of clocks, where a start bit can hold seven tick
# samples, spec 4.3 "Long start"), and 115,200 baud x 16 and x 8 from 50 MHz
# (spec 3's increments).
SWEEP_INCS = [("P 2.0", inc_for_period(2.0)), ("P 2.1", inc_for_period(2.1)),
              ("P 3.3", inc_for_period(3.3)), ("P 8.0", inc_for_period(8.0)),
              ("P 8.02", inc_for_period(8.02)), ("P 9.44", inc_for_period(9.44)),
              ("P 27.127", baud_inc_for(115_200, 16, acc_w=ACC_W)),
              ("P 54.254", baud_inc_for(115_200, 8, acc_w=ACC_W))]
# A period near 2^16 clocks, the longest spec 3 names: 65,536 at ACC_W 16
# (increment 1), 65,281.0 at 24, 65,299.9 at 32.
LONG_INC = inc_for_period(65_300)
# Run lengths beyond the first long sample of the sweep.
SWEEP_BEYOND = 3


def period_of(inc):
    return MODULUS / inc


def ceil_period(inc):
    """ceil(P) in clocks, exactly."""
    return -(-MODULUS // inc)


def ceil_two_periods(inc):
    """ceil(2P) in clocks, exactly: the first n - n0 at which a run is long."""
    return -(-TWO_PERIODS // inc)


class Segment:
    """The inputs of one stretch from reset release: per cycle tick_i,
    phase_i and line_i, and the increment whose addition gave that cycle's
    phase_i (baud_inc of the cycle before). ``phase0`` is the accumulator before cycle 0 (the tick
    generator's reset value is 0; a unit alone can start at any phase), so
    that phase_i in cycle 0 is phase0 + inc and tick_i its carry; phase_i is
    phase0 in the reset cycles before it, so that every tick_i is the carry
    of the phase step into its cycle (ot_low_run's obligation on its
    neighbour, a_tick_is_carry)."""

    def __init__(self, inc, phase0=0, line_in_reset=1):
        # A run under way through the reset: the accumulator is the tick
        # generator's, reset with it (phase 0 in reset).
        assert line_in_reset or phase0 == 0
        self.line_in_reset = line_in_reset
        self.phase0 = phase0 % MODULUS
        self.acc = self.phase0
        self.inc = inc
        self.tick, self.phase, self.line, self.incs = [], [], [], []
        self.last_tick = None
        self.runs = []          # [first cycle, clock samples] of each low run

    @classmethod
    def with_phase_at(cls, inc, cycle, phase):
        """A segment whose phase_i in ``cycle`` is ``phase``."""
        return cls(inc, phase - (cycle + 1) * inc)

    def _step(self, level):
        total = self.acc + self.inc
        self.acc = total % MODULUS
        self.tick.append(total >> ACC_W)
        self.phase.append(self.acc)
        self.line.append(level)
        self.incs.append(self.inc)
        if total >> ACC_W:
            self.last_tick = len(self.tick) - 1

    def set_inc(self, inc):
        """The accumulator adds ``inc`` from the next cycle appended on: its
        phase_i is the last one plus ``inc``."""
        self.inc = inc

    def next_offset(self):
        """Clocks from the last tick at or before the next cycle to it."""
        if (self.acc + self.inc) >> ACC_W:
            return 0
        return None if self.last_tick is None else len(self.tick) - self.last_tick

    def high(self, count):
        for _ in range(count):
            self._step(1)

    def low(self, count, extend=False):
        """``count`` low clock samples: a new run after a high cycle, or with
        ``extend`` more of the run under way."""
        assert count > 0
        if extend:
            assert self.line and self.line[-1] == 0
            self.runs[-1][1] += count
        else:
            assert not self.line or self.line[-1] == 1
            self.runs.append([len(self.line), count])
        for _ in range(count):
            self._step(0)

    def high_until_offset(self, wanted, limit):
        """High cycles until the next cycle lies an offset among ``wanted``
        clocks after a tick; returns that offset."""
        for _ in range(limit):
            offset = self.next_offset()
            if offset in wanted:
                return offset
            self.high(1)
        raise AssertionError(f"no tick offset among {sorted(wanted)} in {limit} cycles")


def reference_long(seg):
    """Spec 4.6 from the clock samples: in a cycle n with line_i low and n0
    the first cycle of its run (line_i low in n0 .. n and high in n0 - 1),
    the run's samples span n - n0 clock periods, (n - n0) x inc in
    accumulator units with a constant increment and, across a change, the
    sum of the increments the accumulator added from cycle n0 to cycle n
    (those that gave phase_i in n0 + 1 .. n). Long when that reaches
    2^(ACC_W+1). The reset values are the cycle before cycle 0: prev 1, and
    line_i as driven in reset (``line_in_reset``), so that a line low
    through the reset has its run's first cycle there, at the tick
    generator's reset phase 0, which run_acc's reset value 0 and run_ticks'
    0 (no tick counted) hold. Returns long per cycle and the run's first
    cycle per cycle (None where the line is high)."""
    constant = len(set(seg.incs)) <= 1
    line = [seg.line_in_reset] + seg.line        # cycle -1 first
    incs = seg.incs[:1] + seg.incs               # acc(0) = acc(-1) + inc
    added = [0] + list(accumulate(incs))         # added[k]: sum of incs[:k]
    out, first = [], []
    n0 = None
    for k, level in enumerate(line):
        n = k - 1
        if level:
            n0 = None
            out.append(0)
            first.append(None)
            continue
        if n0 is None:
            n0 = n
        span = (n - n0) * incs[0] if constant else added[n + 2] - added[n0 + 2]
        out.append(int(span >= TWO_PERIODS))
        first.append(n0)
    return out[1:], first[1:]


def tick_count_cover(seg, want, end):
    """For the cover point only (the oracle is reference_long): in each run
    driven, the ticks K in cycles n0 + 1 .. n where long first holds (spec
    4.6: with 2 the phase compare decided it), and the runs at a constant
    increment that end one clock short of long."""
    ticks_k, short = set(), 0
    for n0, length in seg.runs:
        if n0 + length > end:
            continue
        firsts = [n for n in range(n0, n0 + length) if want[n]]
        if firsts:
            ticks_k.add(min(3, sum(seg.tick[n0 + 1:firsts[0] + 1])))
        elif len(set(seg.incs[n0 + 1:n0 + length + 1])) == 1 and \
                length * seg.incs[n0 + 1] >= TWO_PERIODS:
            short += 1
    return ticks_k, short


async def start(dut):
    """Inputs defined and reset held before the clock starts; each drive
    resets the unit first."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.phase_i.value = 0
    dut.line_i.value = 1
    await Timer(1, unit="ns")
    Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False)


async def reset(dut, line_in_reset=1, phase_in_reset=0):
    """Reset, asserted now, for RESET_CYCLES edges with no tick, phase_i at
    ``phase_in_reset`` (the segment's phase before cycle 0; the tick
    generator's reset phase is 0) and line_i at ``line_in_reset``, released
    at a falling edge; the next rising edge is edge 0 of the next segment.
    long_o must be 0 in reset (prev resets to 1: no run is under way)."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.phase_i.value = phase_in_reset
    dut.line_i.value = line_in_reset
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert read_int(dut.long_o) == 0, "long_o not 0 in reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def drive(dut, seg, label, stop_at=None, reset_done=False):
    """Reset with the segment's reset inputs (with ``reset_done`` the caller
    has reset the unit), then drive each cycle's inputs right after its
    rising edge and compare long_o with the reference once the cycle has
    settled. ``stop_at``: leave after that many cycles, at the falling edge
    of the last (for a reset in operation). Returns the cover facts."""
    if not reset_done:
        await reset(dut, seg.line_in_reset, seg.phase0)
    want, first = reference_long(seg)
    end = len(seg.line) if stop_at is None else stop_at
    prev_tick, prev_line = None, None
    longs = 0
    # The receiver model's low-run measure, compared as well: its reset
    # state stepped through the last reset cycle (phase 0, no tick).
    model = LowRun()
    model.step(seg.line_in_reset, 0, seg.phase0)
    for cycle in range(end):
        await RisingEdge(dut.clk_i)
        tick, level = seg.tick[cycle], seg.line[cycle]
        if tick != prev_tick:
            dut.tick_i.value = tick
            prev_tick = tick
        if level != prev_line:
            dut.line_i.value = level
            prev_line = level
        dut.phase_i.value = seg.phase[cycle]
        await ReadOnly()
        got = read_int(dut.long_o)
        if got != want[cycle]:
            n0 = first[cycle]
            raise AssertionError(
                f"{label}: cycle {cycle}: long_o {got}, reference {want[cycle]} (line_i {level}, "
                f"run from cycle {n0}, n - n0 = {None if n0 is None else cycle - n0}, "
                f"inc {seg.incs[cycle]}, tick_i {tick}, phase_i {seg.phase[cycle]})")
        modelled = model.step(level, tick, seg.phase[cycle])
        assert modelled == want[cycle], \
            f"{label}: cycle {cycle}: model LowRun {modelled}, reference {want[cycle]}"
        longs += got
    await FallingEdge(dut.clk_i)
    ticks_k, short = tick_count_cover(seg, want, end)
    return {"cycles": end, "runs": sum(1 for n0, _ in seg.runs if n0 < end), "long": longs,
            "k": ticks_k, "short": short}


class Tally:
    """Sums the cover facts of several drives."""

    def __init__(self):
        self.cycles = self.runs = self.long = self.short = 0
        self.k = set()

    def add(self, facts):
        self.cycles += facts["cycles"]
        self.runs += facts["runs"]
        self.long += facts["long"]
        self.short += facts["short"]
        self.k |= facts["k"]


def sweep_segment(rng, inc, phase0=0, lengths=None):
    """Every run length from 1 to ceil(2P) + SWEEP_BEYOND clock samples (or
    ``lengths``) at every tick phase: for each length one run starting on
    each offset 0 .. ceil(P) - 1 clocks after a tick, taken in the order
    the tick grid offers them, one to three high cycles between runs."""
    if lengths is None:
        lengths = range(1, ceil_two_periods(inc) + SWEEP_BEYOND + 1)
    offsets = range(ceil_period(inc))
    # The longest offset comes only in the longer tick intervals, which a
    # period just over a whole number of clocks has rarely.
    limit = 1000 * ceil_period(inc) + 1000
    seg = Segment(inc, phase0)
    seg.high(3)
    for length in lengths:
        left = set(offsets)
        while left:
            seg.high(rng.randint(1, 3))
            left.discard(seg.high_until_offset(left, limit))
            seg.low(length)
    seg.high(3)
    return seg


async def run_sweeps(dut, incs, seed):
    rng = random.Random(seed)
    tally = Tally()
    for name, inc in incs:
        seg = sweep_segment(rng, inc)
        label = f"run lengths at every tick phase, {name} (inc {inc}, ACC_W {ACC_W})"
        facts = await drive(dut, seg, label)
        tally.add(facts)
        dut._log.info("%s: %d runs over %d cycles, %d long cycles", label, facts["runs"],
                      facts["cycles"], facts["long"])
    return tally


def log_cover(dut, tally):
    dut._log.info("long first reached with K = %s ticks; %d runs end one clock short of long",
                  sorted(tally.k), tally.short)
    if {2, 3} <= tally.k and tally.short:
        dut._log.info("cover: cp_low_run_long")


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def run_lengths_short_periods(dut):
    """cp_low_run_long: every run length from 1 to ceil(2P) + 3 clock
    samples, each starting on every clock offset after a tick, at tick
    periods 2.0, 2.1, 3.3, 8.0, 8.02 and 9.44 clocks: long_o is 0 for runs
    under two tick periods in every cycle, and 1 from the cycle in which (n -
    n0) x inc reaches 2^(ACC_W+1) to the run's end."""
    await start(dut)
    tally = await run_sweeps(dut, SWEEP_INCS[:6], "low-run-sweep-short")
    log_cover(dut, tally)
    assert {2, 3} <= tally.k and tally.short, "K of 2 and 3, or a run one clock short, not reached"


@cocotb.test(timeout_time=40_000, timeout_unit="ms")
async def run_lengths_115200_periods(dut):
    """The sweep of run_lengths_short_periods at 115,200 baud x 16 and x 8
    (P = 27.127 and 54.254 clocks, spec 3's increments)."""
    await start(dut)
    tally = await run_sweeps(dut, SWEEP_INCS[6:], "low-run-sweep-115200")
    log_cover(dut, tally)
    assert {2, 3} <= tally.k and tally.short, "K of 2 and 3, or a run one clock short, not reached"


@cocotb.test(timeout_time=40_000, timeout_unit="ms")
async def run_lengths_near_2_16(dut):
    """A tick period near 2^16 clocks (65,536 at ACC_W 16, 65,281.0 at 24,
    65,299.9 at 32): runs of 1 to 3 clock samples, then one long run, at
    four tick phases: ceil(2P) + 3 samples from the tick's clock, ceil(2P)
    + 1 from the clock after it, ceil(2P) (one clock short of long) from
    half a period after it and ceil(2P) + 3 from the clock before the next
    tick. Each from reset, the accumulator set so that the long run begins
    in cycle 12 at that phase. long_o against the reference in every
    cycle."""
    await start(dut)
    limit, whole = ceil_two_periods(LONG_INC), ceil_period(LONG_INC)
    tally = Tally()
    for offset, length in ((0, limit + 3), (1, limit + 1), (whole // 2, limit),
                           (whole - 1, limit + 3)):
        # phase_i in the run's first cycle: ``offset`` increments past a
        # wrap, half an increment more (within the tick period)
        seg = Segment.with_phase_at(LONG_INC, 12, min(offset * LONG_INC + LONG_INC // 2,
                                                       MODULUS - 1))
        for short in (1, 2, 3):
            seg.high(1)
            seg.low(short)
        seg.high(12 - len(seg.line))
        seg.low(length)
        seg.high(3)
        n0 = seg.runs[-1][0]
        assert n0 == 12 and seg.phase[n0] // LONG_INC == offset
        label = (f"period {period_of(LONG_INC):.1f} (inc {LONG_INC}, ACC_W {ACC_W}), a run of "
                 f"{length} samples from {offset} clocks after a tick")
        facts = await drive(dut, seg, label)
        tally.add(facts)
        dut._log.info("%s: %d long cycles", label, facts["long"])
    log_cover(dut, tally)
    assert tally.short and tally.k, "the boundary was not reached"


def boundary_incs():
    """Increments at which (n - n0) x inc hits 2^(ACC_W+1) exactly (a power
    of two: m = n - n0 of 4, 16 and 32 clocks, P = 2, 8 and 16), one over
    it (2^(ACC_W+1) + 1 = m x inc: long at n - n0 = m, not at m - 1) and one
    under it (2^(ACC_W+1) - 1 = m x inc: not long at m, long at m + 1), each
    with the smallest m from 3 up that divides the target, up to 2,000
    (none divides 2^17 - 1, a prime, at ACC_W 16). Returns (name, inc, m,
    the first long n - n0)."""
    out = [(f"exact at {m}", TWO_PERIODS // m, m, m) for m in (4, 16, 32)]
    for name, target, first in (("one over", TWO_PERIODS + 1, 0),
                                ("one under", TWO_PERIODS - 1, 1)):
        found = [m for m in range(3, 2001) if target % m == 0 and target // m < MODULUS]
        if found:
            out.append((f"{name} at {found[0]}", target // found[0], found[0],
                        found[0] + first))
    return out


# Phases of the accumulator before cycle 0 for the boundary cases: 0, 1,
# just under the wrap, half way plus an odd amount, and a fixed random one.
BOUNDARY_PHASES = (0, 1, MODULUS - 1, MODULUS // 2 + 7,
                   random.Random("low-run-phase").randrange(MODULUS))


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def exact_boundary(dut):
    """cp_low_run_long: (n - n0) x inc equal to 2^(ACC_W+1) exactly is long
    (the phase compare with acc(n) == acc(n0), K == 2), one less is not and
    one more is (boundary_incs); every run length from 1 to m + 3 at every
    tick phase, from five accumulator phases (BOUNDARY_PHASES). The first
    long sample of every run is also checked against m itself."""
    rng = random.Random("low-run-exact-boundary")
    await start(dut)
    tally = Tally()
    cases = boundary_incs()
    names = [name for name, *_ in cases]
    assert sum(name.startswith("exact") for name in names) == 3 and \
        any(name.startswith("one over") for name in names), f"boundary cases {names}"
    for name, inc, m, first_long in cases:
        for phase0 in BOUNDARY_PHASES:
            seg = sweep_segment(rng, inc, phase0, range(1, m + 4))
            want, _ = reference_long(seg)
            for n0, length in seg.runs:
                assert want[n0:n0 + length] == [int(k >= first_long) for k in range(length)], \
                    f"reference against m: {name}, run from {n0}"
            label = f"boundary {name} (inc {inc}, phase {phase0}, ACC_W {ACC_W})"
            tally.add(await drive(dut, seg, label))
        dut._log.info("boundary %s (inc %d): long from n - n0 = %d at every phase", name, inc,
                      first_long)
    log_cover(dut, tally)
    assert 2 in tally.k, "the phase compare (K == 2) never decided long"


def random_segment(rng, changes):
    """Random runs: a tick period from 1.05 to 200 clocks (log-uniform; under
    two clocks ticks come on consecutive cycles, and the measure is exact at
    every increment), run lengths mostly around two periods, high gaps of 1
    to 2P cycles; with ``changes`` the increment changes at random cycles,
    inside runs as well (spec 4.6: such a run is measured with the mixed
    increments)."""
    def draw_inc():
        return inc_for_period(math.exp(rng.uniform(math.log(1.05), math.log(200))))
    seg = Segment(draw_inc(), rng.randrange(MODULUS))
    seg.high(rng.randint(1, 5))
    for _ in range(rng.randint(40, 80)):
        limit = ceil_two_periods(seg.inc)
        length = max(1, rng.choice([rng.randint(1, limit + 3), rng.randint(limit - 2, limit + 2),
                                    rng.randint(1, 5 * limit)]))
        if changes and rng.random() < 0.7:
            split = rng.randint(1, length)
            seg.low(split)
            seg.set_inc(draw_inc())
            if length > split:
                seg.low(length - split, extend=True)
        else:
            seg.low(length)
        if changes and rng.random() < 0.2:
            seg.set_inc(draw_inc())
        seg.high(rng.choice([1, 1, 2, rng.randint(1, limit)]))
    seg.high(3)
    return seg


@cocotb.test(timeout_time=20_000, timeout_unit="ms")
async def random_runs(dut):
    """Random low runs at random tick periods and phases (random_segment),
    ten segments on fixed seeds at a constant increment each and ten with
    increment changes inside runs; long_o against the reference in every
    cycle."""
    tally = Tally()
    await start(dut)
    for changes in (False, True):
        for index in range(10):
            kind = "mixed" if changes else "constant"
            seg = random_segment(random.Random(f"low-run-random-{kind}-{index}"), changes)
            tally.add(await drive(dut, seg, f"random runs, {kind} increment, segment {index}"))
    dut._log.info("random runs: %d runs over %d cycles, %d long cycles", tally.runs,
                  tally.cycles, tally.long)
    assert tally.long and tally.runs > 1000, "random runs too few or never long"


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def reset_in_run(dut):
    """cp_reset_in_operation (low-run measure): reset asserted in the middle
    of a low run, a quarter cycle after a falling edge, the run one clock
    sample old, one short of long, long, or long for a while, at a random
    accumulator phase. long_o is 0 in reset. With line_i kept low through
    the reset the run's first cycle is the last reset cycle (prev resets to
    1) at the tick generator's reset phase 0, so long_o rises ceil(2P) - 1
    clocks after release; with line_i high in reset and low from the first
    cycle after it (as behind the channel's synchronizer, which resets
    high), ceil(2P) clocks after it. Never from the run before the reset. At
    the sweep's six short periods."""
    rng = random.Random("low-run-reset-in-run")
    await start(dut)
    resets = 0
    for name, inc in SWEEP_INCS[:6]:
        limit = ceil_two_periods(inc)
        for before in (1, limit - 1, limit, limit + 1, limit + 5):
            for line_in_reset in (0, 1):
                seg = Segment(inc, rng.randrange(MODULUS))
                seg.high(rng.randint(1, 2 * ceil_period(inc)))
                seg.low(before)
                seg.high(1)             # appended to end the run; never driven
                await drive(dut, seg, f"before reset, {name}", stop_at=len(seg.line) - 1)
                await Timer(PERIOD_NS // 4, unit="ns")
                await reset(dut, line_in_reset)
                after = Segment(inc, 0, line_in_reset)
                after.low(limit + 3)
                after.high(3)
                want, _ = reference_long(after)
                assert want.index(1) == limit - 1 + line_in_reset, \
                    "reference: long not ceil(2P) after the run's first cycle"
                await drive(dut, after, f"after reset, {name}, {before} samples before it, "
                                        f"line_i {line_in_reset} in reset", reset_done=True)
                resets += 1
    dut._log.info("%d resets in a low run: the run counts from the reset", resets)
