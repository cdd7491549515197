"""ring_size below 8 bytes: no burst is ever issued (spec 2.2), so after the
trigger the records stay in the buffer until it is full and then drop with
ovf_o; a disarm ends the capture once the writer is idle, the buffer being
discarded (spec 7.2). A following arm with a legal ring captures cleanly; then
a one-word ring after a reset in operation, and ring_size 0 without a trigger.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import CAP_IDLE, PAR_NONE
from probe_bench import DEPTH, GlbCfg, ProbeBench, TxFormat, pattern_cfg, channel_cfg
from probe_capture import good_frames, run_capture

TRIG = 0xC3


@cocotb.test()
async def test_ring_below_one_record(dut):
    """Cover points: cp_ring_full_drop, cp_flush_no_ring, cp_reset_in_operation."""
    bench = ProbeBench(dut, "probe-ring-tiny")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, 0)
    await bench.start()
    bench.random_stalls(0.2, 0.2, 0.2)
    chans = [pattern_cfg(bench.fmt[0], TRIG)] + [channel_cfg(bench.fmt[c]) for c in (1, 2, 3)]
    glb = GlbCfg(ring_base=0x5000_0000, ring_size=7, pre_depth=4, flush_timeout=0)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 800), unit="ns")
    tasks = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 3, TRIG)))
             for c in range(4)]
    for task in tasks:
        await task
    await bench.send(0, [(TRIG, "ok")])
    tasks = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 18, TRIG)))
             for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 100)
    pred = bench.predict()
    session = pred.sessions[-1]
    assert session.trigger_cycle is not None
    kept = len(session.retained)
    assert kept == 4
    assert len(session.post) > DEPTH - kept, "not enough records to fill the buffer"
    first_drop = session.post[DEPTH - kept][0]
    assert not bench.aw_trace, f"bursts issued with ring_size 7: {bench.aw_trace[:4]}"
    assert int(dut.wr_ptr_o.value) == glb.ring_base and int(dut.wrap_o.value) == 0
    ovf = bench.levels("ovf_o", pred.end_cycle)
    rise = next((n for n in range(1, pred.end_cycle + 1) if ovf[n] and not ovf[n - 1]), None)
    dut._log.info("first drop pushed in cycle %d, ovf_o high from cycle %s", first_drop, rise)
    assert rise is not None, "ovf_o never set with a full buffer"
    assert first_drop + 1 <= rise <= first_drop + 2, (
        f"ovf_o rises in cycle {rise}, the first dropped record is pushed in cycle {first_drop}")
    bench.cover("cp_ring_full_drop")
    bench.check_trig(pred)

    # Disarm. The specification used to let FLUSH wait for an empty buffer,
    # which no burst can give; now FLUSH ends once the writer is idle and the
    # held records are discarded (spec 7.2).
    assert int(dut.obs_ring_empty_o.value) == 0, "buffer empty although records were written"
    await bench.set_arm(0)
    disarm = bench.arm_log[-1][0]
    await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 50, "busy_o low after the disarm")
    await ClockCycles(dut.clk_i, 20)
    pred = bench.predict(observed_mem=True)
    session = pred.sessions[-1]
    assert session.flush_cycle == disarm + 1, f"FLUSH from cycle {session.flush_cycle}"
    end = session.end_cycle
    assert end is not None and pred.ctrl[end]["state"] == CAP_IDLE, "the model's flush did not end"
    empty = bench.levels("obs_ring_empty_o", pred.end_cycle)
    idle = bench.levels("obs_wr_idle_o", pred.end_cycle)
    assert all(idle[n] for n in range(session.trigger_cycle, pred.end_cycle + 1)), \
        "writer not idle with ring_size below 8"
    assert empty[end - 1] == 0, "ring_empty high: the flush did not end on the no-ring rule"
    busy = bench.levels("busy_o", pred.end_cycle)
    for n in range(session.arm_cycle, pred.end_cycle + 1):
        assert busy[n] == pred.ctrl[n]["busy"], (
            f"cycle {n}: busy_o {busy[n]}, model {pred.ctrl[n]['busy']} (flush {disarm + 1}..{end})")
    bench.cover("cp_flush_no_ring")
    assert not bench.aw_trace
    assert int(dut.ovf_o.value) == 1, "ovf_o is sticky until the next arm"
    bench.check_trig(pred)
    dut._log.info("ring_size %d: FLUSH in cycles %d..%d, the full buffer discarded",
                  glb.ring_size, disarm + 1, end - 1)

    # The next arm takes effect at once; the discarded records never reach
    # memory, the flags clear, a legal ring captures the predicted records.
    bench.random_stalls(0.2, 0.2, 0.2)
    legal = GlbCfg(ring_base=0x5080_0000, ring_size=0x200, pre_depth=5, flush_timeout=0xFFFF)
    await run_capture(bench, legal, 1, TRIG, 6, 12, "legal ring after a tiny one")
    assert len(bench.predict().sessions) == 2

    # A tiny-ring capture again, triggered, then a reset in operation; then a
    # ring of one word.
    await bench.apply(chans, glb)
    await bench.set_arm(1)
    await bench.send(0, [(TRIG, "ok")] + good_frames(rng, bench.fmt[0], 4, TRIG))
    await ClockCycles(dut.clk_i, 50)
    assert int(dut.busy_o.value) == 1 and int(dut.trig_o.value) == 1
    await bench.reset_in_operation()
    bench.cover("cp_reset_in_operation")
    assert int(dut.busy_o.value) == 0 and int(dut.ovf_o.value) == 0
    assert int(dut.trig_o.value) == 0
    bench.random_stalls(0.2, 0.2, 0.2)
    one = GlbCfg(ring_base=0x5100_0008, ring_size=8, pre_depth=3, flush_timeout=0xFFFF)
    await run_capture(bench, one, 2, TRIG, 3, 4, "one-word ring")
    # ring_size 0 and no trigger: a disarm from PRETRIG needs no flush.
    zero = GlbCfg(ring_base=0x5200_0000, ring_size=0, pre_depth=8, flush_timeout=0)
    await bench.apply([channel_cfg(bench.fmt[c]) for c in range(4)], zero)
    await bench.set_arm(0)
    await bench.set_arm(1)
    await bench.send(1, good_frames(rng, bench.fmt[1], 5, TRIG))
    await ClockCycles(dut.clk_i, 100)
    await bench.disarm_and_drain(max_cycles=100)
    assert not bench.bursts_in(bench.arm_log[-2][0])
    bench.check_axi()
