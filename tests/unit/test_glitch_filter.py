"""Unit test of ot_glitch_filter against the model of spec 4.2 (the saturating
counter stepped on ticks, with one clock sample of the new level beyond the
three ticks that end the count): isolated pulses of one to four tick samples
of either polarity; a sweep of single pulses of every length in clock samples
at every tick phase under phase-accumulator ticks of several periods; random
pulse trains under random tick patterns; reset in operation; the set
(set_i, spec 4.2 "Set") in every filter state, with and without a tick of
either sample level in its cycle, twice in a row, and followed by pulses of
every length at every tick phase and set offset. line_o is compared with the
model in every cycle. Cover points: cp_filter_two_sample_pulse,
cp_filter_three_sample_pulse, cp_filter_flip_wait_done,
cp_filter_flip_abandoned.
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
    dut.set_i.value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False)
    await release(dut)


async def release(dut):
    """Reset for RESET_CYCLES edges, released at a falling edge with idle
    inputs; the next rising edge is edge 0 and the model starts there."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.line_i.value = 1
    dut.set_i.value = 0
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert read_int(dut.line_o) == 1, "line_o not 1 in reset"
    dut.rst_ni.value = 1


def model_line(tick_list, line_list, set_list=None):
    ticks = [cycle for cycle, tick in enumerate(tick_list) if tick]
    transitions = [(cycle, level) for cycle, level in enumerate(line_list)
                   if cycle == 0 or level != line_list[cycle - 1]]
    sets = [cycle for cycle, value in enumerate(set_list or ()) if value]
    return Levels(glitch_filter_run(ticks, transitions, set_cycles=sets))


async def drive(dut, tick_list, line_list, label, stop_at=None, set_list=None, state_at=None):
    """Cycle k of the lists is driven in cycle k; line_o is checked each cycle
    against the model. Returns the line_o values seen. stop_at: leave after
    that many cycles (for a reset in operation). set_list: set_i per cycle
    (0 where not given). state_at: cycles whose flops (cnt_q, line_q,
    flip_wait_q, the state after the cycle before): the return is then the
    values seen and those flops by cycle."""
    expected = model_line(tick_list, line_list, set_list)
    set_list = set_list or [0] * len(tick_list)
    seen, states = [], {}
    for cycle, (tick, level, set_high) in enumerate(zip(tick_list, line_list, set_list)):
        if stop_at is not None and cycle == stop_at:
            break
        await RisingEdge(dut.clk_i)
        dut.tick_i.value = tick
        dut.line_i.value = level
        dut.set_i.value = set_high
        await ReadOnly()
        actual = read_int(dut.line_o)
        want = expected.at(cycle)
        assert actual == want, (f"{label}: cycle {cycle}: line_o {actual}, model {want} "
                                f"(tick {tick}, line_i {level}, set_i {set_high})")
        seen.append(actual)
        if state_at is not None and cycle in state_at:
            states[cycle] = (read_int(dut.cnt_q), read_int(dut.line_q), read_int(dut.flip_wait_q))
    await RisingEdge(dut.clk_i)
    dut.tick_i.value = 0
    dut.set_i.value = 0
    if state_at is not None:
        return seen, states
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


async def drive_fast(dut, tick_list, line_list, label, set_list=None):
    """As drive(), for long streams: the inputs change only in the cycles in
    which the lists do (1 ns after the cycle's rising edge), and line_o is
    recorded at each of its changes; its waveform must equal the model's,
    which is the comparison in every cycle. Starts right after release().
    Returns the line_o value of every cycle and, if it differs from the
    model, where (else None). set_list: set_i per cycle (0 where not
    given)."""
    start_ps = round(get_sim_time("ps")) + PERIOD_PS // 2   # edge 0
    changes = []

    async def watch():
        while True:
            await dut.line_o.value_change
            await ReadOnly()
            cycle = (round(get_sim_time("ps")) - start_ps) // PERIOD_PS
            changes.append((cycle, read_int(dut.line_o)))

    watcher = cocotb.start_soon(watch())
    now = (0, 1, 0)
    for cycle, inputs in enumerate(zip(tick_list, line_list, set_list or [0] * len(tick_list))):
        if inputs == now:
            continue
        await Timer(start_ps + cycle * PERIOD_PS + 1000 - round(get_sim_time("ps")), unit="ps")
        dut.tick_i.value, dut.line_i.value, dut.set_i.value = inputs
        now = inputs
    end = len(tick_list)
    await Timer(start_ps + end * PERIOD_PS + 1000 - round(get_sim_time("ps")), unit="ps")
    dut.tick_i.value = 0
    dut.set_i.value = 0
    watcher.cancel()
    got = normalize([(cycle, level) for cycle, level in changes if cycle < end])
    expected = model_line(tick_list, line_list, set_list)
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


def parse_cycles(text):
    """Cycles written one character each: H or L the line without a tick, h
    or l the line with a tick; a * after a cycle's character raises set_i in
    that cycle. Spaces only separate for reading. Returns the tick, line and
    set lists."""
    ticks, line, sets = [], [], []
    for char in text:
        if char == " ":
            continue
        if char == "*":
            sets[-1] = 1
            continue
        assert char in "HLhl", f"bad cycle character {char!r}"
        ticks.append(int(char.islower()))
        line.append(int(char in "Hh"))
        sets.append(0)
    return ticks, line, sets


# Filter states before a set, reached from reset (saturated high, ticks every
# third cycle): name, cycles, then the state after the last of them as (cnt,
# line_q, flip_wait). The line's level in the clock before the first of three
# ticks decides a flip at the third (spec 4.2).
SET_IDLE = "hHH hHH hHH hHH"
SET_LOW = SET_IDLE + " LlLLlLLl"
SET_STATES = (
    ("output 1, count 3", SET_IDLE, (3, 1, 0)),
    ("output 1, count 2", SET_IDLE + " Ll", (2, 1, 0)),
    ("output 1, count 1", SET_IDLE + " LlLLl", (1, 1, 0)),
    ("output 0, count 0", SET_LOW, (0, 0, 0)),
    ("output 0, count 1", SET_LOW + " HHh", (1, 0, 0)),
    ("output 0, count 2", SET_LOW + " HHhHHh", (2, 0, 0)),
    # Three tick samples of the new level from the first one's clock: the
    # flip waits for the set cycle's sample.
    ("flip to 0 waiting", SET_IDLE + " lLLlLLl", (1, 1, 1)),
    ("flip to 1 waiting", SET_LOW + " LL hHHhHHh", (2, 0, 1)),
)
# Ticks of the set cycle's level held after it, then the settle at high.
SET_HOLD_TICKS = 4
SET_SETTLE = "HHh" * 5


def first_flip_after_set(ticks, line, set_cycle, run_first, run_last):
    """Spec 4.2 from the set alone, for a line with a single low run
    run_first..run_last (inclusive; it may begin before the set) and high
    around it: the set leaves the count saturated at 1, so the output falls
    only after three tick samples of the run at or after the set cycle (its
    own tick counts, stepped from the set state) and one clock sample of the
    run beyond them, before the first or after the third. Returns the first
    cycle with line_o 0 (the cycle after the third such tick), or None."""
    counted = [cycle for cycle in range(max(run_first, set_cycle), run_last + 1) if ticks[cycle]]
    if len(counted) < 3:
        return None
    if run_first < counted[0] or run_last > counted[2]:
        return counted[2] + 1
    return None


def low_run_of(line, start):
    """First and last cycle of the low run of ``line`` that holds ``start``
    or, if the line is high there, of the next one (None, None if there is
    none)."""
    first = next((cycle for cycle in range(start, len(line)) if not line[cycle]), None)
    if first is None:
        return None, None
    while first > 0 and not line[first - 1]:
        first -= 1
    last = next((cycle for cycle in range(first, len(line)) if line[cycle]), len(line)) - 1
    return first, last


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def set_every_state(dut):
    """Spec 4.2 "Set" in every filter state: output 1 with count 3, 2 and 1,
    output 0 with count 0, 1 and 2, and a flip waiting to either level; in
    each with no tick in the set cycle and with a tick there, the line 0 or
    1 in it. The output in the set cycle is the state's (flip_wait ? line_i
    : line_q), from the next cycle it is 1, and the flops after the set
    cycle are count 3 (2 after a tick that samples 0), line_q 1 and no
    waiting flip. The set cycle's level is then held for four ticks: held
    at 0, the output falls in the cycle after the third tick sample of 0
    counted from the set cycle's own tick, like a clean edge. line_o against
    the model in every cycle."""
    await start(dut)
    cases = 0
    for name, reach, (count, line_q, flip_wait) in SET_STATES:
        for tick_char in "HLhl":
            level = int(tick_char in "Hh")
            held = (tick_char.upper() * 2 + tick_char.lower()) * SET_HOLD_TICKS
            ticks, line, sets = parse_cycles(f"{reach} {tick_char}* {held} {SET_SETTLE}")
            set_cycle = sets.index(1)
            label = (f"set from {name}, {'a tick' if ticks[set_cycle] else 'no tick'} "
                     f"in the set cycle, line_i {level}")
            seen, states = await drive(dut, ticks, line, label, set_list=sets,
                                       state_at={set_cycle, set_cycle + 1})
            meant = (count, line_q, flip_wait)
            assert states[set_cycle] == meant, \
                f"{label}: state before the set {states[set_cycle]}, meant {meant}"
            unchanged = level if flip_wait else line_q
            assert seen[set_cycle] == unchanged, \
                f"{label}: line_o {seen[set_cycle]} in the set cycle, {unchanged} before it"
            after = (2 if ticks[set_cycle] and not level else 3, 1, 0)
            assert states[set_cycle + 1] == after, \
                f"{label}: (cnt, line_q, flip_wait) {states[set_cycle + 1]} after the set, {after}"
            run_first, run_last = low_run_of(line, set_cycle) if not level else (None, None)
            fall = (first_flip_after_set(ticks, line, set_cycle, run_first, run_last)
                    if run_first is not None else None)
            assert level or fall is not None, f"{label}: the held low level meant a fall"
            end = fall if fall is not None else len(seen)
            assert all(seen[set_cycle + 1:end]), f"{label}: line_o 0 after the set before {end}"
            if fall is not None:
                assert seen[fall] == 0, f"{label}: line_o not 0 in cycle {fall}"
            cases += 1
            await release(dut)
    dut._log.info("set in %d filter states x 4 set cycles: %d cases as spec 4.2", len(SET_STATES),
                  cases)


# Sets in a row from a low filter, each with the level that follows: every
# set restarts the count at 3, so the fall comes on the third tick sample of
# 0 counted from the last set cycle.
SET_TWICE = (
    ("two sets without ticks, line 1", "HH* H* HHh HHh"),
    ("two sets with ticks, line 1", "HH h* h* HHh HHh"),
    ("two sets with ticks sampling 0, line 0 after", "HH l* l* LLl LLl LLl LLl"),
    ("a set with a tick sampling 0, then one without", "HH l* L* LLl LLl LLl LLl"),
    ("a set without a tick, then one with a tick sampling 0", "HH L* l* LLl LLl LLl LLl"),
    ("a set held for seven cycles through two ticks of 0", "HH L*L*l*L*L*l*L* LLl LLl LLl"),
    ("sets on consecutive ticks sampling 0", "HH l*l*l*l* lll"),
)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def set_twice(dut):
    """Sets in consecutive cycles, from the filter at 0 (count 0): with and
    without ticks, sampling 1 or 0, and a set held over several ticks of 0.
    The output is 1 from the cycle after the first set, and where the line
    stays 0 it falls in the cycle after the third tick sample of 0 counted
    from the last set cycle (none of the earlier ones counts). line_o
    against the model in every cycle."""
    await start(dut)
    for name, text in SET_TWICE:
        ticks, line, sets = parse_cycles(f"{SET_LOW} {text} {SET_SETTLE}")
        set_first = sets.index(1)
        set_last = len(sets) - 1 - sets[::-1].index(1)
        label = name
        seen = await drive(dut, ticks, line, label, set_list=sets)
        assert seen[set_first] == 0, f"{label}: line_o not 0 in the first set cycle"
        run_first, run_last = low_run_of(line, set_first)
        fall = (first_flip_after_set(ticks, line, set_last, run_first, run_last)
                if run_first is not None else None)
        end = fall if fall is not None else len(seen)
        assert all(seen[set_first + 1:end]), f"{label}: line_o 0 after the first set before {end}"
        if fall is not None:
            assert seen[fall] == 0, f"{label}: line_o not 0 in cycle {fall}"
        dut._log.info("%s: line_o 1 from the cycle after the first set, %s", label,
                      f"0 from cycle {fall}" if fall is not None else "kept")
        await release(dut)


# Tick periods of the set sweep, the 8x grids of the receiver's set: (name,
# ACC_W, increment), as the phase accumulator of ot_tick_gen (spec 3).
SET_SWEEP_PERIODS = (
    ("3.300 clocks", 32, 1_301_505_241),
    ("8.020 clocks", 32, 535_532_082),
    ("9.440 clocks", 32, 454_975_349),
)
# Pulse offsets from the set cycle: from SET_SWEEP_BEFORE clocks before it
# (the pulse's first samples before the set do not count) to ceil(P) + 1
# after it. High clocks between the filter's low level and the pulse or the
# set, whichever comes first: fewer than one tick period, so the filter is at
# 0 in the set cycle.
SET_SWEEP_BEFORE = 2
SET_SWEEP_HIGH_GAP = 3
# Pulses longer than ceil(2P): ceil(2P) + 1 .. ceil(2P) + this, and one of
# this many tick periods (a start bit and more).
SET_SWEEP_LONGER = 3
SET_SWEEP_LONG_TICKS = 8


def set_sweep_stream(acc_w, increment):
    """One stream per period: trials, each with the filter at 0 (the line
    low for five tick periods), the line high for SET_SWEEP_HIGH_GAP clocks,
    a set and one low pulse at an offset from the set cycle, then the line
    high for six tick periods. The set cycle lies at every tick phase (0 ..
    ceil(P) - 1 clocks after a tick), the pulse at every offset from
    -SET_SWEEP_BEFORE to ceil(P) + 1 from it, for every length from 1 to
    ceil(2P) + SET_SWEEP_LONGER clock samples and one of
    SET_SWEEP_LONG_TICKS tick periods. Returns the lists, the trials as
    (set cycle, pulse first, pulse last, window end) and ceil(2P)."""
    period = (1 << acc_w) / increment
    limit = math.ceil(2 * period)
    phases = math.ceil(period)
    low_lead = math.ceil(5 * period)
    settle = math.ceil(6 * period)
    lengths = list(range(1, limit + SET_SWEEP_LONGER + 1)) + [math.ceil(SET_SWEEP_LONG_TICKS
                                                                        * period)]
    offsets = range(-SET_SWEEP_BEFORE, phases + 2)
    longest = low_lead + SET_SWEEP_HIGH_GAP + phases + SET_SWEEP_BEFORE + max(lengths) + settle
    total = (len(lengths) * len(offsets) * phases + 1) * (longest + phases)
    ticks = accumulator_ticks(acc_w, increment, total)
    tick_at = [cycle for cycle, tick in enumerate(ticks) if tick]
    line = [1] * total
    sets = [0] * total
    trials = []
    cursor, index = phases, 0
    for length in lengths:
        for offset in offsets:
            for phase in range(phases):
                # The set cycle: ``phase`` clocks after the first tick that
                # leaves room for the low lead and the high gap.
                earliest = cursor + low_lead + SET_SWEEP_HIGH_GAP + max(0, -offset)
                while tick_at[index] < earliest:
                    index += 1
                set_cycle = tick_at[index] + phase
                first = set_cycle + offset
                high_from = min(first, set_cycle) - SET_SWEEP_HIGH_GAP
                line[high_from - low_lead:high_from] = [0] * low_lead
                line[first:first + length] = [0] * length
                sets[set_cycle] = 1
                end = first + length + settle
                trials.append((set_cycle, first, first + length - 1, end))
                cursor = end
    total = cursor + phases
    return ticks[:total], line[:total], sets[:total], trials, limit


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def set_pulse_sweep(dut):
    """T3 after a set: under phase-accumulator ticks of 3.3, 8.02 and 9.44
    clocks, the filter at 0, a set at every tick phase, then one low pulse
    at every offset from two clocks before the set to ceil(P) + 1 after it
    and of every length from 1 to ceil(2P) + 3 clock samples, and one of
    eight tick periods. The output is 0 in the set cycle and 1 from the next;
    a pulse under two ticks (at most ceil(2P) samples) never brings it back
    to 0; a longer one does exactly when three of its tick samples at or
    after the set cycle and one clock sample of it beyond them exist, in the
    cycle after the third, like a clean edge (spec 4.2). line_o against the
    model in every cycle."""
    await start(dut)
    for name, acc_w, increment in SET_SWEEP_PERIODS:
        ticks, line, sets, trials, limit = set_sweep_stream(acc_w, increment)
        label = f"set sweep, ticks every {name}"
        seen, differ = await drive_fast(dut, ticks, line, label, set_list=sets)
        wrong, under, under_fell, falls, tick_in_set = [], 0, [], 0, [0, 0]
        for set_cycle, first, last, end in trials:
            want = first_flip_after_set(ticks, line, set_cycle, first, last)
            stop = want if want is not None else end
            got = next((cycle for cycle in range(set_cycle + 1, stop + 1) if not seen[cycle]),
                       None)
            if seen[set_cycle] != 0 or got != want:
                wrong.append((set_cycle, first - set_cycle, last - first + 1, seen[set_cycle], got,
                              want))
            if last - first + 1 <= limit:
                under += 1
                if got is not None:
                    under_fell.append((set_cycle, first - set_cycle, last - first + 1))
            falls += want is not None
            if ticks[set_cycle]:
                tick_in_set[line[set_cycle]] += 1
        dut._log.info("%s: %d trials (%d pulses of 1..%d samples, %d fell after the set); "
                      "%d falls as spec 4.2 gives them; a tick in the set cycle sampling 0 in %d, "
                      "1 in %d; %d unlike the spec's rule (first as (set cycle, offset, length, "
                      "line_o in the set cycle, fall, rule's fall): %s); %d cycles, line_o %s "
                      "the model's", label, len(trials), under, limit, len(under_fell), falls,
                      tick_in_set[0], tick_in_set[1], len(wrong), wrong[:3], len(seen),
                      "as" if differ is None else "unlike")
        assert not under_fell, f"{label}: pulses under two ticks fell after a set: {under_fell[:4]}"
        assert not wrong, f"{label}: {len(wrong)} trials unlike spec 4.2, first {wrong[:4]}"
        assert differ is None, differ
        assert all(tick_in_set), f"{label}: a set cycle tick level not taken"
        await release(dut)
