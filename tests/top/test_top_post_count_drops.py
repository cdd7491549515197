"""Post-trigger count with full-buffer drops (spec 7.1, 7.3): a slow memory
keeps the buffer full so that records are dropped while the count runs; the
dropped ones do not count, the next stored one carries lost, and the capture
still stops after post_count stored records. The buffer's drop decisions are
predicted from the writer's commits (observed through the harness: they
follow the memory's pace). Also a disarm before the count is reached: the
capture ends as on a disarm, done_o stays low.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.capture_model import buffer_depth
from model.ot_types import PAR_NONE, Record
from top_bench import (N_CH, PRE_DEPTH, GlbCfg, TopBench, TxFormat, block_stall_gen,
                       channel_cfg, rec_str)

TRIGGER_BYTE = 0xA5
BUFFER = buffer_depth(PRE_DEPTH, N_CH)


def payload(rng, count):
    return [(rng.choice([v for v in range(256) if v != TRIGGER_BYTE]), "ok")
            for _ in range(count)]


async def traffic(bench, rng, frames):
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, frames))) for c in range(4)]
    for task in tasks:
        await task


def check_memory(bench, session, glb, what):
    dut = bench.dut
    base, size = glb.ring_base & ~7, glb.ring_size & ~7
    words = size // 8
    expected = session.expected
    got = bench.memory_records(base, size, int(dut.wr_ptr_o.value), int(dut.wrap_o.value))
    exp = expected[-words:] if len(expected) >= words else expected
    if got != exp:
        bench.report_mismatch(got, exp)
    assert got == exp, f"{what}: memory does not match the predicted records"
    assert int(dut.wr_ptr_o.value) == base + 8 * (len(expected) % words)
    return got


async def setup(bench, glb):
    dut = bench.dut
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[0].pat_len = 1
    chans[0].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[0].pat_mask = [0xFF, 0, 0, 0]
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(5, unit="ns")


@cocotb.test()
async def test_count_with_drops(dut):
    """A memory that accepts a few beats in long stalls: the buffer stays full, records
    drop while the count runs, the count ends with drops under way.
    Cover points: cp_post_count_drops."""
    bench = TopBench(dut, "top-post-count-drops")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_500_000, 8, PAR_NONE, 0)
    await bench.start()
    for post, (low_min, low_max, free) in ((BUFFER + 20, (300, 500, 1)),
                                           (BUFFER + 50, (150, 250, 1))):
        glb = GlbCfg(ring_base=0x0900_0000, ring_size=0x8000, pre_depth=4, flush_timeout=0,
                     post_count=post)
        bench.stalls(aw=block_stall_gen(rng, low_min, low_max, free),
                     w=block_stall_gen(rng, low_min, low_max, free))
        await setup(bench, glb)
        await traffic(bench, rng, 2)
        await bench.send(0, [(TRIGGER_BYTE, "ok")])
        # Far more records than the buffer holds or the memory takes in time.
        for _ in range(6):
            if int(dut.done_o.value):
                break
            await traffic(bench, rng, 12)
        bench.stalls()
        await bench.wait_done()
        pred = bench.predict(observed_mem=True, freed=bench.freed_by_commits)
        session = pred.sessions[-1]
        what = f"post_count {post}"
        records = check_memory(bench, session, glb, what)
        bench.check_axi()
        bench.check_done(pred, session, expect=True)
        index = bench.check_trig_addr(pred, session, glb)
        assert len(records) - index - 1 == post, f"{what}: {len(records) - index - 1} after"
        dropped = session.dropped
        assert dropped, f"{what}: no drop: the case was not exercised"
        assert int(dut.ovf_o.value) == 1
        lost = [Record.unpack(r) for r in records if Record.unpack(r).lost]
        assert lost, f"{what}: drops without a record marked lost"
        # Drops between the trigger record's push and the stop: the count ran through them.
        trig_push = next(p for p in pred.pushes if p.session == len(pred.sessions) - 1
                         and p.kind == "post" and Record.unpack(p.record).trigger)
        during = [d for d in dropped if trig_push.cycle < d[0] <= session.stop_cycle]
        dut._log.info("%s: %d records, %d dropped (%d while counting), %d marked lost, "
                      "stop in cycle %d", what, len(records), len(dropped), len(during),
                      len(lost), session.stop_cycle)
        assert during, f"{what}: no drop while the count ran"
        bench.cover("cp_post_count_drops")
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 5)


@cocotb.test()
async def test_disarm_before_count(dut):
    """post_count larger than what arrives: the disarm ends the capture (FLUSH, frames in
    flight stored), done_o stays low, memory holds everything stored.
    Cover points: cp_post_count_disarm."""
    bench = TopBench(dut, "top-post-count-disarm")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, c % 2)
    await bench.start()
    for post in (1000, 25):
        bench.random_stalls(0.3, 0.3, 0.3)
        glb = GlbCfg(ring_base=0x0910_0000, ring_size=0x400, pre_depth=5, flush_timeout=8,
                     post_count=post)
        await setup(bench, glb)
        await traffic(bench, rng, 3)
        await bench.send(0, [(TRIGGER_BYTE, "ok")])
        tasks = [cocotb.start_soon(bench.send(c, payload(rng, 4))) for c in range(4)]
        await ClockCycles(dut.clk_i, rng.randrange(1500, 2500))
        await bench.set_arm(0)
        for task in tasks:
            await task
        await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 20000, "busy_o low")
        await ClockCycles(dut.clk_i, 10)
        pred = bench.predict(observed_mem=True)
        session = pred.sessions[-1]
        bench.check_session(session, glb)
        bench.check_axi()
        bench.check_done(pred, session, expect=False)
        index = bench.check_trig_addr(pred, session, glb)
        after = len(session.expected) - index - 1
        assert after < post and int(dut.done_o.value) == 0
        dut._log.info("post_count %d, disarm after %d records past the trigger record", post,
                      after)
        bench.cover("cp_post_count_disarm")
