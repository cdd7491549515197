"""Frames in flight at the end of a capture (spec 7.3). A two-stop frame whose
first stop bit fired the trigger, with arm_i falling before its second stop
bit: it is in memory, and the flush waits for it. At the post-trigger count:
frames completing before the trigger record count as neither, the trigger
record is stored whatever other channels do, and captured frames still in
flight when the count completes are not stored. Memory against the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, Record
from top_bench import GlbCfg, TopBench, TxFormat, channel_cfg

FORMATS = [TxFormat(500_000, 8, PAR_EVEN, 1), TxFormat(625_000, 8, PAR_NONE, 1),
           TxFormat(500_000, 7, PAR_NONE, 1), TxFormat(1_000_000, 8, PAR_NONE, 0)]
TRIGGER_BYTE = 0x7E


def filler(rng, count):
    return [(rng.choice([v for v in range(128) if v != TRIGGER_BYTE]), "ok")
            for _ in range(count)]


def config(glb_fields):
    chans = [channel_cfg(fmt) for fmt in FORMATS]
    chans[0].pat_len = 1
    chans[0].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[0].pat_mask = [0xFF, 0, 0, 0]
    return chans, GlbCfg(**glb_fields)


@cocotb.test()
async def test_disarm_between_stop_bits(dut):
    """arm_i falls between the first and the second stop bit of the two-stop frame that
    fired the trigger, while other channels have frames in flight. Cover points:
    cp_capt_disarm."""
    bench = TopBench(dut, "top-capt-disarm")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.random_stalls(0.2, 0.2, 0.2)
    for delay in (3, 40, 90, 5):
        chans, glb = config(dict(ring_base=0x0700_0000, ring_size=0x800, pre_depth=4,
                                 flush_timeout=10))
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(rng.randrange(1, 20), unit="ns")
        others = [cocotb.start_soon(bench.send(c, filler(rng, 6))) for c in (1, 2, 3)]
        await bench.send(0, filler(rng, 2))
        sender = cocotb.start_soon(bench.send(0, [(TRIGGER_BYTE, "ok")] + filler(rng, 2)))
        # trig_o rises one clock after the first stop strobe; the second stop bit
        # is sampled one bit time (100 clocks) after it.
        await bench.wait_for(lambda: int(dut.trig_o.value) == 1, 20000, "trig_o")
        await ClockCycles(dut.clk_i, delay)
        await bench.set_arm(0)
        disarm_cycle = bench.arm_log[-1][0]
        await sender
        for task in others:
            await task
        await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 20000, "busy_o low")
        await ClockCycles(dut.clk_i, 10)
        pred = bench.predict(observed_mem=True)
        session = pred.sessions[-1]
        records = bench.check_session(session, glb)
        bench.check_axi()
        bench.check_trig_addr(pred, session, glb)
        trig_frame = next(f for f in pred.frames[0] if f.trigger and f.done_cycle > session.arm_cycle)
        assert trig_frame.strobe_cycle < disarm_cycle < trig_frame.done_cycle, (
            f"disarm in cycle {disarm_cycle} not between the strobe {trig_frame.strobe_cycle} "
            f"and the second stop {trig_frame.done_cycle}")
        flagged = [Record.unpack(r) for r in records if Record.unpack(r).trigger]
        assert [(r.channel, r.data) for r in flagged] == [(0, TRIGGER_BYTE)], \
            f"the frame that fired the trigger is not in memory: {flagged}"
        # The flush lasted until that frame was in the buffer.
        push = next(p for p in pred.pushes if p.session == len(pred.sessions) - 1
                    and Record.unpack(p.record).trigger)
        assert push.kind == "post" and push.capt == 1
        assert session.flush_cycle <= push.cycle < session.end_cycle
        late = [p for p in pred.pushes if p.session == len(pred.sessions) - 1
                and p.cycle >= session.flush_cycle]
        dut._log.info("disarm %d clocks after trig_o: %d pushes in FLUSH (%d taken), flush %d..%d",
                      delay, len(late), sum(p.kind == "post" for p in late), session.flush_cycle,
                      session.end_cycle)
        bench.cover("cp_capt_disarm")


@cocotb.test()
async def test_in_flight_at_count(dut):
    """Random two-stop traffic on every channel with small post-trigger counts: memory
    holds the records before the trigger record, the trigger record and exactly
    post_count after it; captured frames in flight at the stop are not stored.
    Cover points: cp_capt_count_end."""
    bench = TopBench(dut, "top-capt-count")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    not_taken = between = 0
    for capture in range(8):
        bench.random_stalls(0.2, 0.2, 0.2)
        post = rng.randint(1, 5)
        chans, glb = config(dict(ring_base=0x0710_0000, ring_size=0x800, pre_depth=3,
                                 flush_timeout=0, post_count=post))
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(rng.randrange(1, 20), unit="ns")
        others = [cocotb.start_soon(bench.send(c, filler(rng, 10), gap_ns=rng.choice([0, 500])))
                  for c in (1, 2, 3)]
        await bench.send(0, filler(rng, rng.randint(0, 2)))
        await bench.send(0, [(TRIGGER_BYTE, "ok")] + filler(rng, 3))
        for task in others:
            await task
        await bench.wait_done()
        pred = bench.predict(observed_mem=True)
        session = pred.sessions[-1]
        records = bench.check_session(session, glb)
        bench.check_axi()
        index = bench.check_trig_addr(pred, session, glb)
        bench.check_done(pred, session, expect=True)
        assert len(records) - index - 1 == post
        trig = Record.unpack(records[index])
        assert (trig.channel, trig.data) == (0, TRIGGER_BYTE)
        mine = [p for p in pred.pushes if p.session == len(pred.sessions) - 1]
        trig_push = next(p for p in mine if Record.unpack(p.record).trigger and p.kind == "post")
        between += sum(1 for p in mine if p.kind == "post" and p.cycle < trig_push.cycle
                       and p.cycle > session.trigger_cycle)
        dropped_at_stop = [p for p in mine if p.capt and p.kind == "discarded"
                           and session.stop_cycle is not None and p.cycle > session.stop_cycle]
        not_taken += len(dropped_at_stop)
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 5)
        dut._log.info("capture %d: post_count %d, %d records, %d captured frames not taken "
                      "after the stop", capture, post, len(records), len(dropped_at_stop))
    dut._log.info("%d records between the trigger event and the trigger record; %d captured "
                  "frames not taken after a stop", between, not_taken)
    assert not_taken, "no captured frame was in flight at a stop: the case was not exercised"
    bench.cover("cp_capt_count_end")
