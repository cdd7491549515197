"""Unit test of ot_glitch_filter against the saturating-counter model (spec 4.2):
isolated one- and two-sample pulses of either polarity never flip line_o, three
do; random pulse trains under random tick patterns; reset in operation.
line_o is compared with the model in every cycle. Cover points:
cp_filter_two_sample_pulse, cp_filter_three_sample_pulse.
"""
BUILD = {
    "toplevel": "ot_glitch_filter",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_glitch_filter.sv"],
    "timeout_s": 180,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.rx_model import Levels, glitch_filter_run

RESET_CYCLES = 4


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


async def start(dut):
    """Inputs defined and reset held before the clock starts."""
    dut.rst_ni.value = 0
    dut.tick_i.value = 0
    dut.line_i.value = 1
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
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
    line_o unchanged; three-sample pulses flip it. Ticks every cycle, every
    3rd and every 7th cycle; each case starts from reset."""
    await start(dut)
    for tick_every in (1, 3, 7):
        for polarity in (0, 1):
            for samples in (1, 2, 3):
                ticks, line, (first, last) = pulse_section(tick_every, samples, polarity)
                assert sum(ticks[first:last]) == samples
                label = (f"{samples}-sample {'high' if polarity else 'low'} pulse, "
                         f"tick every {tick_every}")
                seen = await drive(dut, ticks, line, label)
                assert seen[first - 1] == 1 - polarity, f"{label}: not settled before the pulse"
                flipped = polarity in seen[first:]
                assert flipped == (samples == 3), f"{label}: line_o flipped: {flipped}"
                if samples == 2:
                    dut._log.info("cover: cp_filter_two_sample_pulse (%s)", label)
                else:
                    dut._log.info("%s: line_o flipped %s", label, flipped)
                if samples == 3:
                    dut._log.info("cover: cp_filter_three_sample_pulse (%s)", label)
                await release(dut)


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
