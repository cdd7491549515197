"""Unit test of ot_sync_2ff against a two-stage reference (spec 4.1, 12):
reset value, two-cycle latency, random input stream, reset in operation."""
BUILD = {
    "toplevel": "ot_sync_2ff",
    "sources": ["rtl/common/ot_sync_2ff.sv"],
    "variants": [
        {"name": "w1_default", "parameters": {"WIDTH": 1}},
        {"name": "w1_rv0", "parameters": {"WIDTH": 1, "RESET_VALUE": 0}},
        {"name": "w4_default", "parameters": {"WIDTH": 4}},
        {"name": "w4_rv0", "parameters": {"WIDTH": 4, "RESET_VALUE": 0}},
        {"name": "w4_rv10", "parameters": {"WIDTH": 4, "RESET_VALUE": 10}},
    ],
    "timeout_s": 180,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
WIDTH = PARAMS.get("WIDTH", 1)
MASK = (1 << WIDTH) - 1
# The default RESET_VALUE is '1: every bit high, an idle serial line.
RESET_VALUE = PARAMS.get("RESET_VALUE", MASK) & MASK


class TwoStageRef:
    """sync in cycle n is d_i as driven in cycle n-2; both flops reset to RESET_VALUE."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.first = RESET_VALUE
        self.second = RESET_VALUE

    def step(self, d_in):
        out = self.second
        self.second = self.first
        self.first = d_in
        return out


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


async def start_in_reset(dut, d_start):
    """Defined inputs and reset before the clock runs; release after 3 cycles."""
    dut.rst_ni.value = 0
    dut.d_i.value = d_start
    await Timer(1, unit="ns")
    Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    assert read_int(dut.q_o) == RESET_VALUE, "q_o not at RESET_VALUE in reset"
    dut.rst_ni.value = 1


async def run_cycles(dut, ref, stream, label):
    """Drive one value per cycle (at the falling edge) and compare q_o every cycle."""
    for cycle, d_in in enumerate(stream):
        dut.d_i.value = d_in
        await ReadOnly()
        expected = ref.step(d_in)
        actual = read_int(dut.q_o)
        assert actual == expected, f"{label} cycle {cycle}: q_o {actual:#x}, expected {expected:#x}"
        await FallingEdge(dut.clk_i)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def reset_value_and_latency(dut):
    """RESET_VALUE through reset and release; a step reaches q_o after exactly two edges.
    Cover points: none."""
    other = ~RESET_VALUE & MASK
    await start_in_reset(dut, other)
    ref = TwoStageRef()
    # Cycles 0 and 1 still show the reset value although d_i differs from it.
    stream = [other] * 4 + [RESET_VALUE] * 4 + [other, RESET_VALUE, other] + [other] * 3
    await run_cycles(dut, ref, stream, "latency")
    dut._log.info("reset value %#x and two-cycle latency checked", RESET_VALUE)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def random_stream(dut):
    """Random d_i every cycle, with asynchronous resets in operation;
    cover: cp_reset_in_operation."""
    rng = random.Random(f"sync-2ff-random-stream-w{WIDTH}-rv{RESET_VALUE}")
    await start_in_reset(dut, RESET_VALUE)
    ref = TwoStageRef()
    for phase in range(3):
        # Mix toggling every cycle with long stable runs, as a serial line has.
        stream = []
        while len(stream) < 2000:
            value = rng.getrandbits(WIDTH)
            stream += [value] * rng.choice([1, 1, 1, 2, 3, 16])
        await run_cycles(dut, ref, stream, f"random phase {phase}")
        if phase == 2:
            break
        # Reset in operation: asserted mid-cycle, q_o must return at once.
        dut.rst_ni.value = 0
        dut.d_i.value = ~RESET_VALUE & MASK
        await Timer(2, unit="ns")
        assert read_int(dut.q_o) == RESET_VALUE, "q_o not reset asynchronously"
        dut._log.info("cover: cp_reset_in_operation")
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        assert read_int(dut.q_o) == RESET_VALUE, "q_o left RESET_VALUE during reset"
        ref.reset()
        dut.rst_ni.value = 1
