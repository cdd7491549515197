"""Unit test of ot_glitch_filter against the model of spec 4.2 (the saturating
counter stepped on ticks, with one clock sample of the new level beyond the
three ticks that end the count): isolated pulses of one to four tick samples
of either polarity; a sweep of single pulses of every length in clock samples
at every tick phase under phase-accumulator ticks of several periods; random
pulse trains under random tick patterns; reset in operation. line_o is
compared with the model in every cycle. Cover points:
cp_filter_two_sample_pulse, cp_filter_three_sample_pulse,
cp_filter_flip_wait_done, cp_filter_flip_abandoned.
"""
BUILD = {
    "toplevel": "ot_glitch_filter",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_glitch_filter.sv"],
    "timeout_s": 600,
}

import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.rx_model import FILTER_MAX, GlitchFilter, Levels, glitch_filter_run, normalize

RESET_CYCLES = 4
PERIOD_PS = 20_000


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


async def start(dut):
    """Inputs defined and reset held before the clock starts."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.line_i.value = 1
    await Timer(1, unit="ns")
    Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
    await release(dut)


async def release(dut):
    """Reset for RESET_CYCLES edges, released at a falling edge with idle
    inputs; the next rising edge is edge 0 and the model starts there."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.line_i.value = 1
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert read_int(dut.line_o) == 1, "line_o not 1 in reset"
    dut.rst_ni.value = 1


def model_line(tick_list, line_list):
    ticks = [cycle for cycle, tick in enumerate(tick_list) if tick]
    transitions = [(cycle, level) for cycle, level in enumerate(line_list)
                   if cycle == 0 or level != line_list[cycle - 1]]
    return Levels(glitch_filter_run(ticks, transitions))


async def drive(dut, tick_list, line_list, label, stop_at=None):
    """Cycle k of the lists is driven in cycle k; line_o is checked each cycle
    against the model. Returns the line_o values seen. stop_at: leave after
    that many cycles (for a reset in operation)."""
    expected = model_line(tick_list, line_list)
    seen = []
    for cycle, (tick, level) in enumerate(zip(tick_list, line_list)):
        if stop_at is not None and cycle == stop_at:
            break
        await RisingEdge(dut.clk_i)
        dut.tick_i.value = tick
        dut.line_i.value = level
        await ReadOnly()
        actual = read_int(dut.line_o)
        want = expected.at(cycle)
        assert actual == want, (f"{label}: cycle {cycle}: line_o {actual}, model {want} "
                                f"(tick {tick}, line_i {level})")
        seen.append(actual)
    await RisingEdge(dut.clk_i)
    dut.tick_i.value = 0
    return seen


def pulse_section(tick_every, samples, polarity, settle=10):
    """From reset: the line at the level opposite to ``polarity`` long enough
    to saturate the counter, then a pulse that the ticks (one every
    ``tick_every`` cycles) sample exactly ``samples`` times, then back.
    Returns the lists and the cycle span of the pulse."""
    base = 1 - polarity
    lead = settle * tick_every
    # The pulse starts just after a tick and lasts samples x tick_every cycles.
    first = lead + 1
    last = first + samples * tick_every
    total = last + settle * tick_every
    ticks = [int(cycle % tick_every == 0) for cycle in range(total)]
    line = [polarity if first <= cycle < last else base for cycle in range(total)]
    return ticks, line, (first, last)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def isolated_pulses(dut):
    """cp_filter_two_sample_pulse, cp_filter_three_sample_pulse: one- and
    two-sample pulses, low from a high line and high from a low line, leave
    line_o unchanged; a pulse of three tick samples flips it when it also
    holds the clock before the first of them (ticks every 3rd and 7th
    cycle), and not when every sample of it is a tick (ticks every cycle),
    where four samples flip it. Each case starts from reset."""
    await start(dut)
    for tick_every in (1, 3, 7):
        for polarity in (0, 1):
            for samples in (1, 2, 3, 4):
                ticks, line, (first, last) = pulse_section(tick_every, samples, polarity)
                assert sum(ticks[first:last]) == samples
                label = (f"{samples}-sample {'high' if polarity else 'low'} pulse, "
                         f"tick every {tick_every}")
                seen = await drive(dut, ticks, line, label)
                assert seen[first - 1] == 1 - polarity, f"{label}: not settled before the pulse"
                flipped = polarity in seen[first:]
                # One clock sample of the new level beyond three ticks (spec 4.2).
                want = samples >= 4 or (samples == 3 and tick_every > 1)
                assert flipped == want, f"{label}: line_o flipped: {flipped}"
                if samples == 2:
                    dut._log.info("cover: cp_filter_two_sample_pulse (%s)", label)
                else:
                    dut._log.info("%s: line_o flipped %s", label, flipped)
                if samples == 3 and want:
                    dut._log.info("cover: cp_filter_three_sample_pulse (%s)", label)
                await release(dut)


def tick_aligned_section(tick_every, length, polarity, settle=10):
    """From reset, the line saturated at the level opposite to ``polarity``,
    then a pulse of ``length`` clock samples whose first sample is a tick.
    Returns the lists and the pulse's first cycle."""
    base = 1 - polarity
    first = settle * tick_every
    total = first + length + settle * tick_every
    ticks = [int(cycle % tick_every == 0) for cycle in range(total)]
    line = [polarity if first <= cycle < first + length else base for cycle in range(total)]
    return ticks, line, first


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def flip_wait_pulses(dut):
    """cp_filter_flip_abandoned, cp_filter_flip_wait_done: a pulse that starts
    on a tick and covers exactly three ticks (2 x tick period + 1 clock
    samples) has no clock sample of its level beyond them: the flip waits
    for the next sample and is abandoned, line_o keeps its level; one sample
    longer, the flip completes through flip_wait in the cycle after the
    third tick. Ticks every 2nd, 3rd and 7th cycle, both polarities."""
    await start(dut)
    for tick_every in (2, 3, 7):
        for polarity in (0, 1):
            for extra, want in ((1, False), (2, True)):
                length = 2 * tick_every + extra
                ticks, line, first = tick_aligned_section(tick_every, length, polarity)
                label = (f"{length}-clock {'high' if polarity else 'low'} pulse from a tick, "
                         f"tick every {tick_every}")
                seen = await drive(dut, ticks, line, label)
                flipped = polarity in seen[first:]
                assert flipped == want, f"{label}: line_o flipped: {flipped}"
                if want:
                    # line_o = line_i in the cycle after the third tick
                    assert seen[first + 2 * tick_every + 1] == polarity, \
                        f"{label}: no flip in the cycle after the third tick"
                    dut._log.info("cover: cp_filter_flip_wait_done (%s)", label)
                else:
                    dut._log.info("cover: cp_filter_flip_abandoned (%s)", label)
                await release(dut)


# Tick periods of the sweep: (name, ACC_W, increment) of a phase accumulator
# as ot_tick_gen's (spec 3).
SWEEP_PERIODS = (
    ("115200 baud x 16", 24, 618_475),        # 27.127 clocks
    ("115200 baud x 8", 32, 79_164_837),      # 54.254 clocks
    ("fast rate", 24, 5_084_060),             # 3.300 clocks
    ("integer period", 24, 1 << 21),          # 8 clocks
)
# Pulses longer than the limit in the sweep: ceil(2P) + 1 .. ceil(2P) + this.
SWEEP_LONGER = 4
# Ticks of the base level after each pulse before the next one: enough to
# bring the count, pre and the output back to saturation (spec 4.2).
SWEEP_SETTLE_TICKS = 5


def accumulator_ticks(acc_w, increment, length):
    """A tick in each cycle whose addition carries, as ot_tick_gen."""
    modulus = 1 << acc_w
    acc, out = 0, []
    for _ in range(length):
        acc += increment
        out.append(acc >> acc_w)
        acc %= modulus
    return out


def sweep_stream(acc_w, increment, polarity):
    """One stream per period and polarity: the line saturated at the level
    opposite to ``polarity``, then single pulses of every length from 1 to
    ceil(2P) + SWEEP_LONGER clock samples, each at every tick phase (its
    first sample 0 .. ceil(P) - 1 cycles after a tick). Returns the lists,
    the pulses as (first cycle, length, phase) and ceil(2P)."""
    period = (1 << acc_w) / increment
    limit = math.ceil(2 * period)
    phases = math.ceil(period)
    settle = math.ceil(SWEEP_SETTLE_TICKS * period) + 1
    per_pulse = settle + phases + limit + SWEEP_LONGER
    count = (limit + SWEEP_LONGER) * phases
    total = 2 * settle + count * (per_pulse + phases)
    ticks = accumulator_ticks(acc_w, increment, total)
    base = 1 - polarity
    line = [base] * total
    tick_at = [cycle for cycle, tick in enumerate(ticks) if tick]
    pulses = []
    cursor = 2 * settle
    index = 0
    for length in range(1, limit + SWEEP_LONGER + 1):
        for phase in range(phases):
            while tick_at[index] < cursor:
                index += 1
            first = tick_at[index] + phase
            line[first:first + length] = [polarity] * length
            pulses.append((first, length, phase))
            cursor = first + length + settle
    total = cursor + settle
    return ticks[:total], line[:total], pulses, limit


def saturated_before(ticks, line, pulses, base):
    """The model's filter state in the cycle of each pulse's first sample:
    True where it is saturated at ``base`` (count, line_q, pre, no
    flip_wait). Also counts the flips that completed through flip_wait and
    those abandoned."""
    starts = {first for first, _, _ in pulses}
    filt = GlitchFilter()
    state, waits = {}, {"done": 0, "abandoned": 0}
    prev = 1
    for cycle, (tick, level) in enumerate(zip(ticks, line)):
        if cycle in starts:
            state[cycle] = (filt.count == FILTER_MAX * base and filt.line_q == base
                            and filt.pre == [base, base] and not filt.flip_wait)
        if filt.flip_wait:
            waits["done" if level != filt.line_q else "abandoned"] += 1
        filt.step(level, tick, prev)
        prev = level
    return state, waits


async def drive_fast(dut, tick_list, line_list, label):
    """As drive(), for long streams: the inputs change only in the cycles in
    which the lists do (1 ns after the cycle's rising edge), and line_o is
    recorded at each of its changes; its waveform must equal the model's,
    which is the comparison in every cycle. Starts right after release().
    Returns the line_o value of every cycle and, if it differs from the
    model, where (else None)."""
    start_ps = round(get_sim_time("ps")) + PERIOD_PS // 2   # edge 0
    changes = []

    async def watch():
        while True:
            await dut.line_o.value_change
            await ReadOnly()
            cycle = (round(get_sim_time("ps")) - start_ps) // PERIOD_PS
            changes.append((cycle, read_int(dut.line_o)))

    watcher = cocotb.start_soon(watch())
    tick_now, level_now = 0, 1
    for cycle, (tick, level) in enumerate(zip(tick_list, line_list)):
        if tick == tick_now and level == level_now:
            continue
        await Timer(start_ps + cycle * PERIOD_PS + 1000 - round(get_sim_time("ps")), unit="ps")
        dut.tick_i.value = tick
        dut.line_i.value = level
        tick_now, level_now = tick, level
    end = len(tick_list)
    await Timer(start_ps + end * PERIOD_PS + 1000 - round(get_sim_time("ps")), unit="ps")
    dut.tick_i.value = 0
    watcher.cancel()
    got = normalize([(cycle, level) for cycle, level in changes if cycle < end])
    expected = model_line(tick_list, line_list)
    want = [item for item in expected.transitions if item[0] < end]
    differ = None
    if got != want:
        first = next((index for index, (mine, ref) in enumerate(zip(got, want)) if mine != ref),
                     min(len(got), len(want)))
        differ = (f"{label}: line_o changes differ from the model's from change {first}: "
                  f"line_o {got[first:first + 3]}, model {want[first:first + 3]}")
    seen = Levels(got)
    return [seen.at(cycle) for cycle in range(end)], differ


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def pulse_sweep(dut):
    """T3 at the filter: under phase-accumulator ticks of period P (27.127,
    54.254, 3.3 and 8 clocks), single pulses of every length from 1 to
    ceil(2P) clock samples, each at every tick phase, both polarities, from
    a saturated line: line_o never leaves the line's level (a pulse under 2P
    clocks is seen on at most ceil(2P) samples, spec 4.2). Pulses of
    ceil(2P) + 1 to ceil(2P) + 4 samples flip it exactly where the model
    does. line_o against the model in every cycle."""
    await start(dut)
    for name, acc_w, increment in SWEEP_PERIODS:
        period = (1 << acc_w) / increment
        for polarity in (0, 1):
            base = 1 - polarity
            ticks, line, pulses, limit = sweep_stream(acc_w, increment, polarity)
            saturated, waits = saturated_before(ticks, line, pulses, base)
            assert all(saturated.values()), f"{name}: a pulse started on an unsaturated filter"
            label = f"sweep {name} (P {period:.3f}), {'high' if polarity else 'low'} pulses"
            seen, differ = await drive_fast(dut, ticks, line, label)
            ends = [first for first, _, _ in pulses[1:]] + [len(seen)]
            under, under_flipped, flipped_over, over = 0, [], {}, {}
            for (first, length, phase), end in zip(pulses, ends):
                flipped = any(level != base for level in seen[first:end])
                if length <= limit:
                    under += 1
                    if flipped:
                        under_flipped.append((length, phase))
                else:
                    over[length] = over.get(length, 0) + 1
                    flipped_over[length] = flipped_over.get(length, 0) + int(flipped)
            dut._log.info("%s: %d pulses of 1..%d clock samples at every tick phase, %d "
                          "flipped line_o (first, as (samples, phase): %s); longer (samples: "
                          "flipped of pulses): %s; the model's flips through flip_wait %d, "
                          "abandoned %d; %d cycles, line_o %s the model's", label, under,
                          limit, len(under_flipped), under_flipped[:4],
                          {n: f"{flipped_over[n]}/{over[n]}" for n in over}, waits["done"],
                          waits["abandoned"], len(seen), "as" if differ is None else "unlike")
            assert not under_flipped, (f"{label}: {len(under_flipped)} pulses under 2P flipped "
                                       f"line_o, first (samples, phase) {under_flipped[:6]}")
            assert differ is None, differ
            assert waits["abandoned"] and waits["done"], f"{label}: a flip_wait path not taken"
            await release(dut)
    dut._log.info("cover: cp_filter_flip_abandoned (sweep), cp_filter_flip_wait_done (sweep)")


def random_stream(rng, length):
    """Runs of random length on the line (many of one to three samples) and a
    tick pattern that changes density from stretch to stretch."""
    ticks, line = [], []
    level = 1
    density = 1.0
    while len(line) < length:
        if rng.random() < 0.05:
            density = rng.choice([1.0, 0.9, 0.5, 0.2, 0.05])
        run = rng.choice([1, 1, 2, 2, 3, 3, 4, 5, 8, 20, 60])
        for _ in range(run):
            line.append(level)
            ticks.append(int(rng.random() < density))
        level ^= 1
    return ticks[:length], line[:length]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_pulse_trains(dut):
    """Random pulse trains under random tick patterns, every cycle against the
    model, with three resets in operation at random cycles
    (cp_reset_in_operation)."""
    rng = random.Random("glitch-filter-random-trains")
    await start(dut)
    for segment in range(4):
        ticks, line = random_stream(rng, 12_000)
        stop_at = rng.randint(2_000, 11_000) if segment < 3 else None
        await drive(dut, ticks, line, f"random segment {segment}", stop_at)
        if stop_at is not None:
            dut._log.info("reset in operation at cycle %d of segment %d", stop_at, segment)
            await release(dut)
    dut._log.info("cover: cp_reset_in_operation")
