"""Unit test of ot_axi_writer's flush timer at its top value (spec section 8):
records wait with draining off for longer than the largest flush_timeout, so
the timer reaches its maximum; once draining resumes the short burst goes
out at once. Same bench and per-cycle checks as test_axi_writer.
"""
BUILD = {
    "toplevel": "tb_axi_writer",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_axi_writer.sv", "tests/unit/tb_axi_writer.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles

from test_axi_writer import make_bench

TIMEOUT_MAX = 0xFFFF
WAIT_CYCLES = TIMEOUT_MAX + 100


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_flush_timer_at_maximum(dut):
    """Three records wait 65,635 cycles with drain_i low and flush_timeout
    0xFFFF: the timer counts every cycle with records waiting (spec 8), so
    the first cycle drain_i is high the short burst is due; the bench's
    liveness check allows ISSUE_SLACK cycles."""
    bench = await make_bench(dut, "axi-writer-timer-max")
    await bench.start_session(0x0005_0000, 0x800, TIMEOUT_MAX)
    dut.drain_i.value = 0
    bench.push(3)
    await ClockCycles(dut.clk_i, WAIT_CYCLES)
    assert not bench.bursts, "burst issued with drain_i low"
    assert bench.timer_ref > TIMEOUT_MAX, f"records waited only {bench.timer_ref} cycles"
    issue_from = bench.cycle
    dut.drain_i.value = 1
    await bench.wait_until(lambda: bench.bursts, 40, "short burst after the timer's maximum")
    waited = bench.bursts[0].issue_cycle - issue_from
    dut._log.info("short burst of %d issued %d cycles after drain_i rose",
                  bench.bursts[0].length, waited)
    assert [b.length for b in bench.bursts] == [3]
    await bench.flush_and_finish()
