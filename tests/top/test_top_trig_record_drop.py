"""The trigger record dropped for a full buffer (spec 7.1, 7.3, 8): at
PRE_DEPTH 1 (a buffer of two entries) and BURST_LEN 1, with one pre-trigger
record held and the memory stalled, frames on all four channels complete in
the same cycle as the trigger frame; the packer pushes them on consecutive
cycles, one is written and the others are dropped. The models predict, from
the writer's commits (observed through the harness), whether the trigger
frame's record is the one written or one of the dropped. When it is dropped it
is still the trigger record: the post-trigger count starts from it and the
capture ends on its count (done_o), ovf_o is set, the next stored record
carries lost, and trig_addr_valid_o stays low for the capture although a later
flagged record is in memory. When it is written, the trigger address is its
own. Memory, done_o and trig_o against the models, on a fixed seed.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "parameters": {"PRE_DEPTH": 1, "BURST_LEN": 1},
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_NONE, Record
from top_bench import (BURST_LEN, PRE_DEPTH, GlbCfg, TopBench, TxFormat, channel_cfg, hold_gen,
                       rec_str)

TRIGGER_BYTE = 0x5A
POST_COUNT = 3
# Cycles the memory holds AWREADY and WREADY low from just before the
# simultaneous frames: longer than a frame (200 cycles at 2.5 Mbaud, 16x),
# so no entry is freed while the four records are pushed.
HOLD_CYCLES = 450
FILLER = [v for v in range(256) if v != TRIGGER_BYTE]


async def capture(bench, trig_ch, label):
    """One capture: a pre-trigger record on channel 0, then one frame on every
    channel at once (the trigger byte on trig_ch), then post frames one at a
    time: filler, the trigger byte again on trig_ch (a later flagged record),
    and more filler than the count takes. Returns the records in memory, the
    prediction and the session."""
    dut = bench.dut
    rng = bench.rng
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[trig_ch].pat_len = 1
    chans[trig_ch].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[trig_ch].pat_mask = [0xFF, 0, 0, 0]
    glb = GlbCfg(ring_base=0x0A00_0000, ring_size=0x400, pre_depth=1, flush_timeout=0,
                 post_count=POST_COUNT)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 20), unit="ns")
    await ClockCycles(dut.clk_i, 10)
    await bench.send(0, [(rng.choice(FILLER), "ok")])
    await ClockCycles(dut.clk_i, 50)
    bench.stalls(aw=hold_gen(HOLD_CYCLES), w=hold_gen(HOLD_CYCLES))
    tasks = [cocotb.start_soon(bench.send(c, [(TRIGGER_BYTE if c == trig_ch
                                               else rng.choice(FILLER), "ok")]))
             for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, HOLD_CYCLES)
    post = [(3, rng.choice(FILLER)), (trig_ch, TRIGGER_BYTE)] + \
        [(rng.randrange(4), rng.choice(FILLER)) for _ in range(POST_COUNT + 1)]
    for channel, data in post:
        await bench.send(channel, [(data, "ok")])
        await ClockCycles(dut.clk_i, 40)
    bench.stalls()
    await bench.wait_done()
    pred = bench.predict(observed_mem=True, freed=bench.freed_by_commits)
    session = pred.sessions[-1]
    base, size = glb.ring_base, glb.ring_size
    records = bench.memory_records(base, size, int(dut.wr_ptr_o.value), int(dut.wrap_o.value))
    expected = session.expected
    if records != expected:
        bench.report_mismatch(records, expected)
    assert records == expected, f"{label}: memory does not match the predicted records"
    assert int(dut.wr_ptr_o.value) == base + 8 * len(expected)
    bench.check_axi()
    bench.check_trig(pred, session.arm_cycle)
    bench.check_done(pred, session, expect=True)
    return glb, records, pred, session


@cocotb.test()
async def test_trigger_record_drop(dut):
    """The trigger frame on the channel the packer serves first (its record is written)
    and on channels served later (its record is dropped), predicted by the models.
    Cover points: cp_post_count_drops (trigger record dropped)."""
    assert PRE_DEPTH == 1 and BURST_LEN == 1, "this test needs PRE_DEPTH 1 and BURST_LEN 1"
    bench = TopBench(dut, "top-trig-record-drop")
    for c in range(4):
        bench.fmt[c] = TxFormat(2_500_000, 8, PAR_NONE, 0)
    await bench.start()
    outcomes = set()
    for trig_ch in (2, 1, 0, 3):
        label = f"trigger frame on ch{trig_ch}"
        glb, records, pred, session = await capture(bench, trig_ch, label)
        pushes = [p for p in pred.pushes if p.session == len(pred.sessions) - 1]
        trig_push = next(p for p in pushes if Record.unpack(p.record).trigger)
        assert trig_push.kind in ("post", "dropped"), f"{label}: trigger record {trig_push.kind}"
        dropped = trig_push.kind == "dropped"
        outcomes.add(dropped)
        # The four frames completed in one cycle, the trigger frame among them.
        trig_frame = next(f for f in pred.frames[trig_ch]
                          if f.trigger and f.done_cycle > session.arm_cycle)
        together = [c for c in range(4)
                    if any(f.done_cycle == trig_frame.done_cycle for f in pred.frames[c])]
        assert together == [0, 1, 2, 3], f"{label}: frames completing with the trigger: {together}"
        assert session.trigger_cycle == trig_frame.strobe_cycle
        # Pre-trigger record, the one record of the four written, then the count.
        assert len(session.dropped) == 3, f"{label}: {len(session.dropped)} records dropped"
        assert len(records) == 2 + POST_COUNT, f"{label}: {len(records)} records in memory"
        assert int(dut.ovf_o.value) == 1, f"{label}: ovf_o low after the drops"
        after = Record.unpack(records[2])
        assert after.lost == 1 and after.lost_count == 3, \
            f"{label}: record after the drops {rec_str(records[2])}"
        assert not any(Record.unpack(r).lost for r in records[3:])
        # The capture stopped on the POST_COUNT-th record stored after the trigger record.
        stored_after = [p for p in pushes if p.kind == "post" and p.cycle > trig_push.cycle]
        assert session.stop_cycle == stored_after[POST_COUNT - 1].cycle, \
            f"{label}: stop in cycle {session.stop_cycle}"
        assert int(dut.done_o.value) == 1
        trig_lost = [n for n in range(session.arm_cycle, pred.end_cycle + 1)
                     if pred.ctrl[n]["trig_lost"]]
        valid = bench.out_levels(bench.obs_events["trig_addr_valid_o"], pred.end_cycle)
        if dropped:
            assert trig_lost == [trig_push.cycle], f"{label}: model trig_lost in {trig_lost}"
            assert Record.unpack(records[1]).trigger == 0
            # A later flagged record is in memory, and is not taken for the trigger record.
            later = [k for k, r in enumerate(records) if Record.unpack(r).trigger]
            assert later and later[0] > 2, f"{label}: no later flagged record in memory"
            assert not any(valid[session.arm_cycle + 1:]), \
                f"{label}: trig_addr_valid_o set although the trigger record was dropped"
            assert int(dut.trig_addr_o.value) == 0, \
                f"{label}: trig_addr_o {int(dut.trig_addr_o.value):#x} with no trigger record"
            dut._log.info("%s: trigger record dropped in cycle %d; stop in cycle %d; later "
                          "flagged record at index %d, no trigger address", label,
                          trig_push.cycle, session.stop_cycle, later[0])
            bench.cover("cp_post_count_drops")
        else:
            assert trig_lost == [], f"{label}: model trig_lost in {trig_lost}"
            index = bench.check_trig_addr(pred, session, glb)
            assert index == 1, f"{label}: trigger record at index {index}"
            dut._log.info("%s: trigger record written; stop in cycle %d", label,
                          session.stop_cycle)
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 10)
    assert outcomes == {True, False}, f"trigger record dropped in {outcomes} only"
