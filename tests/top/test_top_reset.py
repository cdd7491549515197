"""Reset in operation: rst_ni asserted while frames are on every line and
bursts are in flight. Every output returns to its reset value during reset;
after release the block captures again from a fresh configuration, with the
lines still busy, and memory equals the models for the new run.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, GlbCfg
from top_bench import TopBench, TxFormat, block_stall_gen, channel_cfg, stall_gen

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(2_000_000, 8, PAR_EVEN, 0),
           TxFormat(1_250_000, 7, PAR_ODD, 1), TxFormat(625_000, 8, PAR_NONE, 0)]


async def traffic(bench, rng, frames):
    tasks = [cocotb.start_soon(bench.send(c, [(rng.randrange(256), "ok") for _ in range(frames)]))
             for c in range(4)]
    for task in tasks:
        await task


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset during frames and bursts, twice, then a clean capture.
    Cover points: cp_reset_in_operation."""
    bench = TopBench(dut, "top-reset")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    chans = [channel_cfg(fmt) for fmt in FORMATS]
    chans[0].trig_break_en = 1
    glb = GlbCfg(ring_base=0x0A00_0000, ring_size=0x400, pre_depth=10, flush_timeout=0)
    for round_index in range(2):
        bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), block_stall_gen(rng, 200, 400, 1))
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(3, unit="ns")
        await bench.send(0, [(0, "break")])
        sender = cocotb.start_soon(traffic(bench, rng, 12))
        await bench.wait_for(lambda: int(dut.aw_count_o.value) > int(dut.b_count_o.value)
                             and all(src.active for src in bench.sources), 100_000,
                             "frames on every line with a burst in flight")
        await Timer(rng.randrange(1, 60), unit="ns")
        in_flight = int(dut.aw_count_o.value) - int(dut.b_count_o.value)
        busy_lines = sum(1 for src in bench.sources if src.active)
        dut._log.info("reset with %d bursts in flight and %d lines mid-frame", in_flight, busy_lines)
        bench.stalls()
        dut.rst_ni.value = 0
        await Timer(1, unit="ns")
        await ClockCycles(dut.clk_i, 2)
        for name in ("trig_o", "busy_o", "ovf_o", "bus_err_o", "wrap_o", "m_axi_awvalid",
                     "m_axi_wvalid"):
            assert int(getattr(dut, name).value) == 0, f"{name} not at its reset value in reset"
        if in_flight and busy_lines == 4:
            bench.cover("cp_reset_in_operation")
        await bench.reset_in_operation(cycles=3)
        # Traffic goes on across the release; the channels are disabled until configured.
        await ClockCycles(dut.clk_i, 50)
        assert int(dut.busy_o.value) == 0 and int(dut.trig_o.value) == 0
        await sender
    # Clean capture after the resets, lines busy while the configuration lands.
    bench.random_stalls(0.2, 0.2, 0.2)
    sender = cocotb.start_soon(traffic(bench, rng, 6))
    await Timer(2500, unit="ns")
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await sender
    await bench.send(0, [(0, "break")])
    await traffic(bench, rng, 10)
    await ClockCycles(dut.clk_i, 100)
    await bench.disarm_and_drain()
    pred = bench.predict()
    bench.check_session(pred.sessions[-1], glb)
    bench.check_trig(pred)
    bench.check_axi()
