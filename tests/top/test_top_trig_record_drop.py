"""The trigger record dropped for a full buffer under memory backpressure
(spec 7.1, 7.3, 8), and written when it fits: at PRE_DEPTH 1 and BURST_LEN 1
the buffer has DEPTH = 8 entries (four channels), one of them holding a
pre-trigger record. The trigger frame is 8N2 at 100 kbaud on one channel; the
trigger event is its first stop strobe, and its record is pushed one bit time
(500 clocks) later, after the second stop sample. The other three channels
run 5N1 at 2.5 Mbaud and complete three frames each, all after the trigger
event, while the memory holds AWREADY and WREADY low, so no entry is freed:
of the ten records pushed after the trigger event (nine and the trigger
record) seven are written and three dropped. Where the trigger record falls
among them is set by the start of one fast channel: its first frame
completes just before the trigger frame (the trigger record is the eighth
push and is dropped) or just after it (the seventh push: it is written and
fills the buffer). The models predict which, from the writer's commits
(observed through the harness). When it is dropped it is still the trigger
record: the post-trigger count starts from it and the capture ends on its
count (done_o), ovf_o is set, the next stored record carries lost, and
trig_addr_valid_o stays low for the capture although a later flagged record
is in memory. When it is written, the trigger address is its own. Memory,
done_o and trig_o against the models, on a fixed seed.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "parameters": {"PRE_DEPTH": 1, "BURST_LEN": 1},
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.capture_model import LOST_COUNT_MAX, buffer_depth
from model.ot_types import PAR_NONE, Record
from top_bench import (BURST_LEN, N_CH, PERIOD_NS, PRE_DEPTH, GlbCfg, TopBench, TxFormat,
                       channel_cfg, hold_gen, rec_str)

TRIGGER_BYTE = 0x5A
POST_COUNT = 3
DEPTH = buffer_depth(PRE_DEPTH, N_CH)
SLOW = TxFormat(100_000, 8, PAR_NONE, 1)      # the trigger channel: 500 clocks a bit
FAST = TxFormat(2_500_000, 5, PAR_NONE, 0)    # the others: a frame every 140 clocks
FAST_FRAMES = 3                               # per fast channel, inside the stop bit
# Records pushed after the trigger event while nothing is freed: the fast
# channels' frames and the trigger record. DEPTH - 1 of them are written.
BURST = (N_CH - 1) * FAST_FRAMES + 1
DROPS = BURST - (DEPTH - 1)
# Times from the start of the trigger frame, in ns. Its first stop strobe
# comes about 9.7 bit times after its start edge (the filter's flip and nine
# and a half bits), its second stop sample one bit later; a fast frame
# completes about 2,715 ns after its start edge.
SLOW_STROBE_NS = 96_900
SLOW_DONE_NS = SLOW_STROBE_NS + 10_000
FAST_DONE_NS = 2_715
FAST_FRAME_NS = 2_800
# The two fast channels that always complete before the trigger record:
# their first frames planned 75 and 105 clocks after the trigger event.
EARLY_START_NS = [SLOW_STROBE_NS + 1_500 - FAST_DONE_NS, SLOW_STROBE_NS + 2_100 - FAST_DONE_NS]
# The third: its first frame planned 65 clocks before or after the trigger
# frame completes (the test checks the side it falls on).
SWING_NS = 1_300
# The memory stall, from the trigger frame's start until every fast frame is
# pushed (the last one about 7,000 ns after the trigger frame completes).
HOLD_CYCLES = (SLOW_DONE_NS + SWING_NS + FAST_FRAME_NS * FAST_FRAMES + 4_000) // PERIOD_NS
FILLER = [v for v in range(256) if v != TRIGGER_BYTE]
# (trigger channel, the swinging fast channel, its first frame after the trigger frame's)
CAPTURES = [(2, 3, False), (1, 0, True), (0, 2, False), (3, 1, True)]


async def send_at(bench, channel, delay_ns, frames):
    if delay_ns:
        await Timer(delay_ns, unit="ns")
    await bench.send(channel, frames)


async def capture(bench, trig_ch, swing_ch, late, label):
    """One capture: a pre-trigger record on a fast channel, then the trigger
    frame on trig_ch with the memory stalled and FAST_FRAMES frames on each
    other channel inside its second stop bit (swing_ch's first one just
    before or just after the trigger frame completes), then post frames one
    at a time: filler, the trigger byte again on trig_ch (a later flagged
    record), and more filler than the count takes. Returns the records in
    memory, the prediction and the session."""
    dut = bench.dut
    rng = bench.rng
    fast = [c for c in range(N_CH) if c != trig_ch]
    early = [c for c in fast if c != swing_ch]
    for c in range(N_CH):
        bench.set_format(c, SLOW if c == trig_ch else FAST)
    chans = [channel_cfg(bench.fmt[c]) for c in range(N_CH)]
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
    await bench.send(early[0], [(rng.choice(FILLER), "ok")])
    await ClockCycles(dut.clk_i, 50)
    await FallingEdge(dut.clk_i)
    stall_cycle = bench.cycle_now()
    bench.stalls(aw=hold_gen(HOLD_CYCLES), w=hold_gen(HOLD_CYCLES))
    swing_ns = SLOW_DONE_NS + (SWING_NS if late else -SWING_NS) - FAST_DONE_NS
    starts = dict(zip(early, EARLY_START_NS))
    starts[swing_ch] = swing_ns
    tasks = [cocotb.start_soon(send_at(bench, trig_ch, 0, [(TRIGGER_BYTE, "ok")]))]
    tasks += [cocotb.start_soon(send_at(bench, c, starts[c],
                                        [(rng.choice(FILLER), "ok") for _ in range(FAST_FRAMES)]))
              for c in fast]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, max(1, stall_cycle + HOLD_CYCLES + 20 - bench.cycle_now()))
    post = [(early[0], rng.choice(FILLER)), (trig_ch, TRIGGER_BYTE)] + \
        [(rng.randrange(N_CH), rng.choice(FILLER)) for _ in range(POST_COUNT + 1)]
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
    return glb, records, pred, session, stall_cycle


@cocotb.test()
async def test_trigger_record_drop(dut):
    """The trigger record pushed after the buffer filled (dropped) and as the
    record that fills it (written), predicted by the models.
    Cover points: cp_post_count_drops (trigger record dropped)."""
    assert PRE_DEPTH == 1 and BURST_LEN == 1 and DEPTH == 8, \
        "this test needs PRE_DEPTH 1, BURST_LEN 1 and a buffer of 8 entries (N_CH 4)"
    assert 1 <= DROPS <= LOST_COUNT_MAX
    bench = TopBench(dut, "top-trig-record-drop")
    await bench.start()
    outcomes = set()
    for trig_ch, swing_ch, late in CAPTURES:
        label = f"trigger frame on ch{trig_ch}, ch{swing_ch} {'after' if late else 'before'} it"
        glb, records, pred, session, stall_cycle = await capture(bench, trig_ch, swing_ch, late,
                                                                 label)
        pushes = [p for p in pred.pushes if p.session == len(pred.sessions) - 1]
        trig_push = next(p for p in pushes if Record.unpack(p.record).trigger)
        assert trig_push.kind in ("post", "dropped"), f"{label}: trigger record {trig_push.kind}"
        dropped = trig_push.kind == "dropped"
        outcomes.add(dropped)
        trig_frame = next(f for f in pred.frames[trig_ch]
                          if f.trigger and f.done_cycle > session.arm_cycle)
        assert session.trigger_cycle == trig_frame.strobe_cycle
        # One pre-trigger record, then BURST pushes after the trigger event
        # while the memory frees nothing: FAST_FRAMES of every fast channel
        # and the trigger record.
        assert len(session.pretrig) == 1 and len(session.retained) == 1, \
            f"{label}: {len(session.pretrig)} records pushed before the trigger"
        burst = [p for p in pushes if session.trigger_cycle < p.cycle < stall_cycle + HOLD_CYCLES]
        dut._log.info("%s: trigger event in cycle %d, trigger frame complete in %d; pushes "
                      "during the stall: %s", label, session.trigger_cycle,
                      trig_frame.done_cycle,
                      [(p.cycle, Record.unpack(p.record).channel, p.kind) for p in burst])
        channels = sorted(Record.unpack(p.record).channel for p in burst)
        assert channels == sorted([c for c in range(N_CH) if c != trig_ch] * FAST_FRAMES
                                  + [trig_ch]), f"{label}: pushes during the stall {channels}"
        assert bench.freed_by_commits(burst[-1].cycle + 1, session.arm_cycle) == 0, \
            f"{label}: entries freed during the stall"
        swing_first = next(f for f in pred.frames[swing_ch] if f.done_cycle > session.trigger_cycle)
        assert (swing_first.done_cycle > trig_frame.done_cycle) == late, \
            f"{label}: ch{swing_ch} first frame in cycle {swing_first.done_cycle}, " \
            f"trigger frame in {trig_frame.done_cycle}"
        before = [p for p in burst if p.cycle < trig_push.cycle]
        assert len(before) == (DEPTH - 2 if late else DEPTH - 1), \
            f"{label}: {len(before)} records pushed before the trigger record"
        # The pre-trigger record and DEPTH - 1 written, DROPS dropped, then the count.
        assert len(session.dropped) == DROPS, f"{label}: {len(session.dropped)} records dropped"
        assert len(records) == DEPTH + POST_COUNT, f"{label}: {len(records)} records in memory"
        assert int(dut.ovf_o.value) == 1, f"{label}: ovf_o low after the drops"
        assert not any(Record.unpack(r).lost for r in records[:DEPTH])
        after = Record.unpack(records[DEPTH])
        assert after.lost == 1 and after.lost_count == DROPS, \
            f"{label}: record after the drops {rec_str(records[DEPTH])}"
        assert not any(Record.unpack(r).lost for r in records[DEPTH + 1:])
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
            assert not any(Record.unpack(r).trigger for r in records[:DEPTH])
            # A later flagged record is in memory, and is not taken for the trigger record.
            later = [k for k, r in enumerate(records) if Record.unpack(r).trigger]
            assert later and later[0] > DEPTH, f"{label}: no later flagged record in memory"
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
            assert index == DEPTH - 1, f"{label}: trigger record at index {index}"
            dut._log.info("%s: trigger record written; stop in cycle %d", label,
                          session.stop_cycle)
        await bench.set_arm(0)
        await ClockCycles(dut.clk_i, 10)
    assert outcomes == {True, False}, f"trigger record dropped in {outcomes} only"
