"""Post-trigger count and automatic stop (spec 7.3): post_count 0, 1, a count
that exactly fills the memory ring and one that wraps it, with random AXI
stalls. The capture stops by itself with arm_i still high: memory, wr_ptr_o,
wrap_o, done_o and the trigger address against the models; records beyond
the count are neither stored nor losses.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_NONE, Record
from top_bench import GlbCfg, TopBench, TxFormat, channel_cfg, stall_gen

TRIGGER_BYTE = 0xC3
PRE = 6


def payload(rng, count):
    return [(rng.choice([v for v in range(256) if v != TRIGGER_BYTE]), "ok")
            for _ in range(count)]


async def capture(bench, glb, post_frames, what):
    """Arm, pre-trigger traffic on all channels, the trigger on channel 0, then
    post_frames frames per channel; ends on the count (or a disarm when
    post_count is 0). Returns (prediction, session, records in memory)."""
    dut = bench.dut
    rng = bench.rng
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[0].pat_len = 1
    chans[0].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[0].pat_mask = [0xFF, 0, 0, 0]
    bench.clear_memory(glb.ring_base, glb.ring_size + 64)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 20), unit="ns")
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, 3), gap_ns=rng.choice([0, 700])))
             for c in range(4)]
    for task in tasks:
        await task
    await bench.send(0, [(TRIGGER_BYTE, "ok")])
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, post_frames),
                                          gap_ns=rng.choice([0, 300])))
             for c in range(4)]
    for task in tasks:
        await task
    if glb.post_count:
        await bench.wait_done()
        assert int(dut.arm_i.value) == 1
        # arm_i is still high: the capture stays stopped.
        await ClockCycles(dut.clk_i, 200)
        assert int(dut.busy_o.value) == 0 and int(dut.done_o.value) == 1
    else:
        await ClockCycles(dut.clk_i, 300)
        assert int(dut.done_o.value) == 0, "done_o without a post-trigger count"
        await bench.disarm_and_drain()
    pred = bench.predict(observed_mem=True)
    session = pred.sessions[-1]
    assert session.trigger_cycle is not None, f"{what}: model saw no trigger"
    records = bench.check_session(session, glb)
    index = bench.check_trig_addr(pred, session, glb)
    bench.check_done(pred, session, expect=bool(glb.post_count))
    bench.check_trig(pred, session.arm_cycle)
    bench.check_axi()
    expected = session.expected
    # Independent of the chain: exactly post_count records after the trigger record.
    assert index == bench.trigger_index(expected)
    after = len(expected) - index - 1
    if glb.post_count:
        assert after == glb.post_count, f"{what}: {after} records after the trigger record"
        # Frames were sent well beyond the count: the rest were not stored, no loss.
        assert int(dut.ovf_o.value) == 0
        stored_after_stop = [p for p in pred.pushes if p.session == len(pred.sessions) - 1
                             and session.stop_cycle is not None and p.cycle > session.stop_cycle
                             and p.kind in ("post", "pretrig")]
        assert not stored_after_stop, f"{what}: model stored after the stop"
    dut._log.info("%s: %d records (%d pre-trigger, trigger record at %d, %d after), ring %d "
                  "words, wrap %d", what, len(expected), len(session.retained), index, after,
                  (glb.ring_size & ~7) // 8, int(dut.wrap_o.value))
    return pred, session, records


@cocotb.test()
async def test_post_count(dut):
    """post_count 0, 1, exact fill and wrap of the memory ring, random stalls, arm_i left
    high after the stop; the next arm clears done_o. Cover points: cp_post_count_0_1,
    cp_post_count_fill, cp_post_count_wrap."""
    bench = TopBench(dut, "top-post-count")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, 0)
    await bench.start()
    cases = [("post_count 0", 0, 64, 8), ("post_count 1", 1, 64, 6),
             ("exact fill", 23, PRE + 1 + 23, 10), ("wrap", 40, PRE + 1 + 40 - 13, 14),
             ("exact fill, long", 70, PRE + 1 + 70, 22)]
    for what, post, words, post_frames in cases:
        bench.random_stalls(0.3, 0.3, 0.3)
        glb = GlbCfg(ring_base=0x0300_0000 + 0x1000 * len(bench.arm_log) - 8 * rng.randrange(4),
                     ring_size=8 * words, pre_depth=PRE, flush_timeout=rng.choice([0, 30]),
                     post_count=post)
        pred, session, records = await capture(bench, glb, post_frames, what)
        if post == 0:
            bench.cover("cp_post_count_0_1")
        elif post == 1:
            bench.cover("cp_post_count_0_1")
        if words == len(session.expected):
            # Exactly full: wrapped to the base, nothing overwritten.
            assert int(dut.wrap_o.value) == 1 and int(dut.wr_ptr_o.value) == glb.ring_base & ~7
            assert records == session.expected
            bench.cover("cp_post_count_fill")
        if words < len(session.expected):
            assert int(dut.wrap_o.value) == 1
            bench.cover("cp_post_count_wrap")
        # A new rising edge clears done_o and starts a new capture.
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 3)
        if post:
            assert int(dut.done_o.value) == 1, "done_o fell with arm_i"
            await bench.set_arm(1)
            await ClockCycles(dut.clk_i, 3)
            assert int(dut.done_o.value) == 0, "the arm did not clear done_o"
            assert int(dut.trig_addr_valid_o.value) == 0, "the arm did not clear trig_addr_valid_o"
            await bench.set_arm(0)
            await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 2000, "busy_o low")
