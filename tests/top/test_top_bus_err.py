"""SLVERR and DECERR from memory: bus_err_o sets, writing halts at a burst
boundary (no new AW, issued bursts finish, wr_ptr_o frozen), memory below
wr_ptr_o holds exactly the predicted records, and a re-arm clears the flag
and captures cleanly.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, GlbCfg
from top_bench import (RESP_DECERR, RESP_SLVERR, TopBench, TxFormat, block_stall_gen,
                       channel_cfg, stall_gen)


async def traffic(bench, rng, frames=30):
    tasks = [cocotb.start_soon(bench.send(c, [(rng.randrange(256), "ok") for _ in range(frames)]))
             for c in range(4)]
    for task in tasks:
        await task


@cocotb.test()
async def test_bus_error_halt_and_rearm(dut):
    """Error on the third burst of a session, B responses stalled so two
    bursts are in flight. Cover points: cp_axi_err_halt, cp_axi_two_outstanding."""
    bench = TopBench(dut, "top-bus-err")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_EVEN if c % 2 else PAR_NONE, 0)
    await bench.start()
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[0].trig_break_en = 1
    for resp in (RESP_SLVERR, RESP_DECERR):
        # ------------------------------------------------ the failing session
        glb = GlbCfg(ring_base=0x0600_0000, ring_size=0x8000, pre_depth=8, flush_timeout=0)
        bench.clear_memory(glb.ring_base, 0x1000)
        bench.stalls(stall_gen(rng, 0.2), stall_gen(rng, 0.2), block_stall_gen(rng, 150, 300, 1))
        bench.inject = {bench.b_seen + 2: resp}
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(11, unit="ns")
        await bench.send(0, [(0, "break")])
        sender = cocotb.start_soon(traffic(bench, rng, 40))
        await bench.wait_for(lambda: int(dut.bus_err_o.value) == 1, 100_000, "bus_err_o")
        aw_at_error = int(dut.aw_count_o.value)
        # Bursts awaiting a response when the error came, the failing one included.
        outstanding = aw_at_error - int(dut.b_count_o.value) + 1
        await ClockCycles(dut.clk_i, 2)
        wr_ptr_frozen = int(dut.wr_ptr_o.value)
        await sender
        await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 20_000, "busy_o low in HALTED")
        assert int(dut.bus_err_o.value) == 1
        assert int(dut.aw_count_o.value) <= aw_at_error + 1, "AW issued after the error"
        assert int(dut.aw_count_o.value) == int(dut.b_count_o.value), "issued bursts unanswered"
        assert int(dut.wr_ptr_o.value) == wr_ptr_frozen, "wr_ptr_o moved after the error"
        bench.check_axi()
        bench.cover("cp_axi_err_halt")
        if outstanding >= 2:
            bench.cover("cp_axi_two_outstanding")
        pred = bench.predict(bus_err_from_design=True)
        session = pred.sessions[-1]
        written = (wr_ptr_frozen - glb.ring_base) // 8
        got = bench.memory_records(glb.ring_base, glb.ring_size, wr_ptr_frozen, False)
        assert written > 0, "nothing acknowledged before the error"
        if got != session.expected[:written]:
            bench.report_mismatch(got, session.expected[:written])
        assert got == session.expected[:written], "memory below wr_ptr_o differs from the prediction"
        dut._log.info("%s: %d records below wr_ptr_o, %d bursts in flight at the error",
                      "SLVERR" if resp == RESP_SLVERR else "DECERR", written, outstanding)
        # The whole of the acknowledged bursts is there: wr_ptr_o is on a burst boundary.
        bench.check_trig(pred, first=session.arm_cycle)
        # ------------------------------------------------ re-arm, clean session
        bench.stalls()
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 10)
        assert int(dut.bus_err_o.value) == 1, "bus_err_o cleared before a re-arm"
        bench.inject = {}
        glb = GlbCfg(ring_base=0x0700_0000, ring_size=0x800, pre_depth=4, flush_timeout=5)
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 3)
        await bench.set_arm(1)
        await ClockCycles(dut.clk_i, 3)
        assert int(dut.bus_err_o.value) == 0, "re-arm did not clear bus_err_o"
        await bench.send(0, [(0, "break")])
        await traffic(bench, rng, 10)
        await ClockCycles(dut.clk_i, 100)
        await bench.disarm_and_drain()
        pred = bench.predict(bus_err_from_design=True)
        bench.check_session(pred.sessions[-1], glb)
        bench.check_trig(pred, first=pred.sessions[-1].arm_cycle)
        bench.check_axi()
