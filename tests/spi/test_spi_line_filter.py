"""Unit test of os_line_filter against the model (doc/odeon_spi.rst 3.2):
random line activity with pulses of L - 1, L and L + 1 samples at every
length 0..15 and length changes while a change is inside the filter; the
output is compared in every cycle.
"""
BUILD = {
    "toplevel": "os_line_filter",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/spi/os_pkg.sv", "rtl/spi/os_line_filter.sv"],
    "timeout_s": 300,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.spi_model import LineFilter


@cocotb.test()
async def test_line_filter(dut):
    """Cover points: cp_filter_off, cp_filter_pulse_l_minus_1 (every L, 2, 5
    and 15 included), cp_filter_pulse_l, cp_filter_len_change."""
    rng = random.Random("spi-line-filter")
    dut.rst_ni.value = 0
    dut.line_i.value = 1
    dut.len_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 20, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    model = LineFilter()
    # stimulus per cycle: (line, length)
    stim = []
    level = 1
    for length in list(range(16)) + [rng.randrange(16) for _ in range(20)]:
        for width in (max(length - 1, 1), length, length + 1, rng.randint(1, 20)):
            stim += [(level, length)] * (length + 3)
            stim += [(1 - level, length)] * width
            stim += [(level, length)] * (length + 3)
        for _ in range(40):
            if rng.random() < 0.3:
                level ^= 1
            stim.append((level, length))
    # length changes while a change is in the filter
    for _ in range(60):
        length = rng.randrange(16)
        stim += [(level, length)] * 20
        level ^= 1
        stim += [(level, length)] * rng.randint(1, max(length, 1))
        stim += [(level, rng.randrange(16))] * 20
    for n, (line, length) in enumerate(stim):
        dut.line_i.value = line
        dut.len_i.value = length
        await ReadOnly()
        got = int(dut.line_o.value)
        want = model.step(line, length)
        assert got == want, f"cycle {n}: line_o {got}, model {want} (line {line}, L {length})"
        await FallingEdge(dut.clk_i)
    dut._log.info("%d cycles compared", len(stim))
