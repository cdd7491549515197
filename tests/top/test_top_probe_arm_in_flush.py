"""An arm request made while a capture is still flushing to a slow memory:
the flush completes, then the new capture starts (spec 7.2). Both captures'
memory, the time-base restart, the sticky flags clearing at the second arm
and the global configuration taken at the arm, not at the request.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
    "variants": [
        {"name": "default"},
        {"name": "burst5_out1", "parameters": {"BURST_LEN": 5, "MAX_OUTSTANDING": 1}},
        {"name": "pre16_burst8", "parameters": {"PRE_DEPTH": 16, "BURST_LEN": 8}},
    ],
}

import os

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import CAP_FLUSH, CAP_PRETRIG, PAR_NONE, Record
from probe_bench import (DEPTH, GlbCfg, ProbeBench, TxFormat, blocked_gen, channel_cfg,
                         pattern_cfg, slow_gen, stall_gen)

TRIG1, TRIG2 = 0xA5, 0x3C
# Capture 1 writes a full buffer plus one record: its ring is smaller, so it wraps.
GLB1 = GlbCfg(ring_base=0x3000_0000, ring_size=(DEPTH * 5 // 8) * 8, pre_depth=8, flush_timeout=0)
# Applied before the second arm request, then replaced while it waits: the
# capture must use the copy pending when the arm takes effect.
GLB_DECOY = GlbCfg(ring_base=0x3200_0000, ring_size=64 * 8, pre_depth=2, flush_timeout=0)
GLB2 = GlbCfg(ring_base=0x3100_0FC0, ring_size=24 * 8, pre_depth=5, flush_timeout=0)


def payload(rng, count, avoid):
    out = []
    for _ in range(count):
        data = rng.randrange(256)
        out.append((data if data not in avoid else data ^ 0x01, "ok"))
    return out


@cocotb.test()
async def test_arm_request_during_flush(dut):
    """Capture 1 overflows a blocked memory and wraps its ring; arm_i falls,
    pulses, and rises again while slow bursts are still in flight; capture 2
    starts after the flush. Cover points: cp_ring_full_drop,
    cp_axi_split_4k, cp_axi_split_ring_end."""
    bench = ProbeBench(dut, "probe-arm-in-flush-" + os.environ.get("OT_TEST_VARIANT", "default"))
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000 if c == 3 else 1_000_000, 8, PAR_NONE, 0)
    await bench.start()
    fmt = bench.fmt
    chans1 = [pattern_cfg(fmt[0], TRIG1)] + [channel_cfg(fmt[c]) for c in (1, 2, 3)]
    chans2 = [channel_cfg(fmt[c]) for c in (0, 1)] + [pattern_cfg(fmt[2], TRIG2),
                                                      channel_cfg(fmt[3])]
    for glb in (GLB1, GLB_DECOY, GLB2):
        bench.clear_memory(glb.ring_base, glb.ring_size + 64)

    # ---- capture 1: memory blocked, so the buffer fills and drops
    bench.stalls(blocked_gen(), blocked_gen(), blocked_gen())
    await bench.apply(chans1, GLB1)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 500), unit="ns")
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, 4, {TRIG1}), gap_ns=500))
             for c in range(4)]
    for task in tasks:
        await task
    await bench.send(0, [(TRIG1, "ok")])
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, 20, {TRIG1}))) for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 50)
    assert int(dut.ovf_o.value) == 1, "ovf_o not set with a blocked memory"
    assert int(dut.b_count_o.value) == 0
    # A slow memory from here on; one frame after the first response carries
    # lost and lost_count.
    bench.stalls(slow_gen(rng, 40, 100, 2), slow_gen(rng, 40, 100, 2), stall_gen(rng, 0.3))
    await bench.wait_for(lambda: int(dut.b_count_o.value) >= 1, 20_000, "first response")
    await ClockCycles(dut.clk_i, 20)
    await bench.send(1, [(0x5A, "ok")])
    await ClockCycles(dut.clk_i, 40)

    # ---- disarm with most of the buffer still to write; arm again during FLUSH
    await bench.set_arm(0)
    disarm_cycle = bench.arm_log[-1][0]
    flush_traffic = cocotb.start_soon(bench.send(3, payload(rng, 40, {TRIG1, TRIG2})))
    await bench.apply(chans2, GLB_DECOY)
    await ClockCycles(dut.clk_i, 60)
    # A request that is withdrawn before the flush ends is forgotten.
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(0)
    await ClockCycles(dut.clk_i, 40)
    assert int(dut.busy_o.value) == 1, "flush already over: memory not slow enough"
    await bench.set_arm(1)
    request_cycle = bench.arm_log[-1][0]
    await ClockCycles(dut.clk_i, 30)
    await bench.apply(chans2, GLB2)
    await bench.wait_for(lambda: int(dut.wr_ptr_o.value) == GLB2.ring_base, 40_000,
                         "second capture started (wr_ptr_o at the new ring_base)")

    # ---- capture 2, on a faster memory
    bench.random_stalls(0.2, 0.2, 0.2)
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, 5, {TRIG2}), gap_ns=700))
             for c in (1, 2)]
    for task in tasks:
        await task
    await bench.send(2, [(TRIG2, "ok")])
    tasks = [cocotb.start_soon(bench.send(c, payload(rng, 8, {TRIG2}))) for c in (0, 1, 2)]
    for task in tasks:
        await task
    await flush_traffic
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()
    await bench.wait_sources()

    # ---- prediction. Observed from the design: wr_idle and ring_empty (how
    # long the flush lasts is memory timing); checked below against the AXI
    # trace. Predicted: everything else, including the arm cycle.
    pred = bench.predict(observed_mem=True)
    assert len(pred.sessions) == 2, f"{len(pred.sessions)} arms took effect, expected 2"
    cap1, cap2 = pred.sessions
    arm2 = cap2.arm_cycle
    assert pred.ctrl[request_cycle]["state"] == CAP_FLUSH, (
        f"cycle {request_cycle}: the model is in state {pred.ctrl[request_cycle]['state']}"
        " at the arm request, not FLUSH")
    assert cap1.flush_cycle == disarm_cycle + 1
    responses1 = bench.responses(cap1.arm_cycle, arm2)
    last_b = max(b for b, _ in responses1)
    dut._log.info("disarm in cycle %d, request %d, last response of capture 1 %d, arm %d",
                  disarm_cycle, request_cycle, last_b, arm2)
    assert request_cycle < last_b, "the request did not come while bursts were in flight"

    # The observed wr_idle and ring_empty against the AXI trace: busy while a
    # burst is unanswered or a record unacknowledged, free within 3 cycles.
    wr_idle = bench.levels("obs_wr_idle_o", pred.end_cycle)
    ring_empty = bench.levels("obs_ring_empty_o", pred.end_cycle)
    bursts1 = bench.bursts_in(cap1.arm_cycle, arm2)
    for (issue, _, beats), (b_cycle, _) in zip(bursts1, responses1):
        for n in range(issue + 1, b_cycle + 1):
            assert wr_idle[n] == 0, f"cycle {n}: wr_idle high with the burst of cycle {issue} unanswered"
    assert 1 in wr_idle[last_b + 1:last_b + 4], "wr_idle not high within 3 cycles of the last response"
    records1, dropped1, ambiguous = cap1.written(responses1)
    assert not ambiguous, f"pushes at {ambiguous} race a commit"
    acked = 0
    for b_cycle, beats in responses1:
        if acked < len(records1):
            for n in range(cap1.trigger_cycle + 3, b_cycle + 1):
                assert ring_empty[n] == 0, f"cycle {n}: ring_empty with records unacknowledged"
        acked += beats
    assert acked == len(records1), f"{acked} beats acknowledged, {len(records1)} records written"
    assert 1 in ring_empty[last_b + 1:last_b + 4], "ring_empty not high within 3 cycles"
    assert last_b < arm2 <= last_b + 4, (
        f"the second arm in cycle {arm2}, the flush's last response in cycle {last_b}")

    # Capture 1: drops (the blocked memory), the lost record, the wrapped ring.
    assert dropped1 > 0
    lost = [Record.unpack(r) for r in records1 if Record.unpack(r).lost]
    assert [(r.channel, r.data, r.lost_count) for r in lost] == [(1, 0x5A, min(dropped1, 7))], \
        f"lost records {lost}"
    bench.cover("cp_ring_full_drop")
    assert len(records1) == DEPTH + 1
    bench.check_ring(GLB1, records1, bench.level("wr_ptr_o", arm2), bench.level("wrap_o", arm2),
                     "capture 1")
    assert bench.check_burst_rules(GLB1, cap1.arm_cycle, arm2)
    assert cap1.discarded, "no frame completed during FLUSH: the discard was not exercised"
    flush_recs = {rec for _, rec in cap1.discarded}
    assert not flush_recs & set(records1)

    # Sticky flags: set through FLUSH, clear at the end of the arm cycle (spec 7.2).
    for name, value in (("ovf_o", 1), ("wrap_o", 1)):
        assert bench.level(name, arm2) == value, f"{name} not {value} in the arm cycle {arm2}"
        assert bench.level(name, arm2 + 1) == 0, f"{name} not cleared at the end of cycle {arm2}"
    assert bench.level("wr_ptr_o", arm2 + 1) == GLB2.ring_base, "wr_ptr_o not at ring_base after arm"
    assert bench.level("bus_err_o", pred.end_cycle) == 0

    # Capture 2: the configuration pending at the arm, ts from the arm, no drops.
    assert cap2.glb == GLB2, f"capture 2 took {cap2.glb}"
    assert pred.ctrl[arm2 + 1]["ts"] == 0 and pred.ctrl[arm2 + 1]["state"] == CAP_PRETRIG
    records2, dropped2, ambiguous = cap2.written(bench.responses(arm2))
    assert dropped2 == 0 and not ambiguous
    assert int(dut.ovf_o.value) == 0
    straddle = [r for r in cap2.retained if Record.unpack(r).ts > (1 << 39)]
    if straddle:
        dut._log.info("%d retained records started before the arm (ts from before the clear)",
                      len(straddle))
    bench.check_ring(GLB2, records2, int(dut.wr_ptr_o.value), int(dut.wrap_o.value), "capture 2")
    assert bench.check_burst_rules(GLB2, arm2)
    first_ts = min(Record.unpack(r).ts for r in records2 if Record.unpack(r).ts < (1 << 39))
    assert first_ts < 20_000, f"capture 2 timestamps do not restart at the arm ({first_ts})"
    trig = [Record.unpack(r) for r in records2 if Record.unpack(r).trigger]
    assert [(r.channel, r.data) for r in trig] == [(2, TRIG2)]
    bench.check_trig(pred)
    bench.check_axi()
