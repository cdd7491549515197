"""Memory backpressure beyond the buffer: AWREADY and WREADY held low while
more records arrive than the buffer's DEPTH entries hold (spec 7.1). Records
beyond it are dropped, the next written record carries lost = 1 and the
saturated lost_count, ovf_o sets, and the next arm clears it.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.capture_model import buffer_depth
from model.ot_types import PAR_NONE, GlbCfg, Record
from top_bench import N_CH, PRE_DEPTH, TopBench, TxFormat, channel_cfg, rec_str

BUFFER = buffer_depth(PRE_DEPTH, N_CH)


async def traffic(bench, rng, frames):
    tasks = [cocotb.start_soon(bench.send(c, [(rng.randrange(256), "ok") for _ in range(frames)]))
             for c in range(4)]
    for task in tasks:
        await task


@cocotb.test()
async def test_backpressure_drop(dut):
    """Stall memory, overfill the buffer twice (a few drops, then more than
    seven). Cover points: cp_ring_full_drop."""
    bench = TopBench(dut, "top-overflow")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, 0)
    await bench.start()
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[0].trig_break_en = 1
    for extra in (3, 30):
        glb = GlbCfg(ring_base=0x0900_0000, ring_size=0x4000, pre_depth=6, flush_timeout=0)
        bench.clear_memory(glb.ring_base, glb.ring_size)
        # Memory does not accept anything until released.
        bench.ram.aw_channel.pause = True
        bench.ram.w_channel.pause = True
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(5, unit="ns")
        await traffic(bench, rng, 2)                 # pre-trigger records
        await bench.send(0, [(0, "break")])          # trigger
        pred = bench.predict()
        session = pred.sessions[-1]
        room = BUFFER - len(session.retained)
        # Fill the buffer, then drop `extra` more, all while memory is stalled.
        frames_needed = room + extra - len(session.post)
        per_ch = -(-frames_needed // 4)
        await traffic(bench, rng, per_ch)
        await ClockCycles(dut.clk_i, 200)
        assert int(dut.ovf_o.value) == 1, "ovf_o not set with the buffer overfilled"
        release_cycle = bench.cycle_now()
        bench.ram.aw_channel.pause = False
        bench.ram.w_channel.pause = False
        await ClockCycles(dut.clk_i, 2000)
        await traffic(bench, rng, 3)                 # the first of these carries lost
        await ClockCycles(dut.clk_i, 200)
        await bench.disarm_and_drain()
        pred = bench.predict()
        session = pred.sessions[-1]
        # Everything pushed before the release beyond the buffer is lost.
        before = [r for r in session.post_with_cycles if r[0] < release_cycle]
        after = [r for r in session.post_with_cycles if r[0] >= release_cycle]
        kept = session.retained + [r for _, r in before[:room]]
        dropped = len(before) - room
        assert dropped >= extra, f"only {dropped} records over the buffer"
        first = Record.unpack(after[0][1])
        first.lost, first.lost_count = 1, min(dropped, 7)
        expected = kept + [first.pack()] + [r for _, r in after[1:]]
        wr_ptr = int(dut.wr_ptr_o.value)
        got = bench.memory_records(glb.ring_base, glb.ring_size, wr_ptr, int(dut.wrap_o.value))
        if got != expected:
            bench.report_mismatch(got, expected)
            for index, rec in enumerate(got[room - 2:room + 6 + len(session.retained)]):
                dut._log.info("memory %d: %s", index, rec_str(rec))
        assert got == expected, "memory after drops differs from the prediction"
        assert int(dut.ovf_o.value) == 1
        bench.check_axi()
        bench.cover("cp_ring_full_drop")
        dut._log.info("dropped %d records, lost_count %d", dropped, min(dropped, 7))
        # The next arm clears ovf_o.
        await bench.set_arm(1)
        await ClockCycles(dut.clk_i, 3)
        assert int(dut.ovf_o.value) == 0, "arm did not clear ovf_o"
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 3)
