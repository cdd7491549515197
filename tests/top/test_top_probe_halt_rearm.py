"""A bus error while flushing, with arm_i raised again around it (spec 7.2):
a request made before the halt is dropped, so bus_err_o stays set and the
block stays halted until arm_i falls and rises again; a rising edge made after
the halt, while issued bursts still finish, is kept. Each ends in a clean capture.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import CAP_FLUSH, CAP_HALTED, CAP_PRETRIG, PAR_NONE
from probe_bench import (AxiResp, GlbCfg, ProbeBench, TxFormat, blocked_gen, channel_cfg,
                         pattern_cfg, slow_gen, stall_gen)
from probe_capture import good_frames, run_capture

TRIG = 0x96
BURSTS_BEFORE_DISARM = 2


async def failing_capture(bench, glb, chans):
    """Arm, trigger, traffic; B responses blocked so that two full bursts wait
    for their responses when arm_i falls. Returns the disarm cycle."""
    dut = bench.dut
    rng = bench.rng
    bench.clear_memory(glb.ring_base, glb.ring_size)
    bench.stalls(stall_gen(rng, 0.1), stall_gen(rng, 0.1), blocked_gen())
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 700), unit="ns")
    tasks = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 3, TRIG)))
             for c in range(bench.n_ch)]
    for task in tasks:
        await task
    await bench.send(0, [(TRIG, "ok")])
    # 4 kept + the trigger + 40 records: more than two full bursts, less than
    # the buffer, so nothing drops while the responses are held back.
    tasks = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 10, TRIG)))
             for c in range(bench.n_ch)]
    for task in tasks:
        await task
    await bench.wait_for(lambda: int(dut.aw_count_o.value) == BURSTS_BEFORE_DISARM, 2000,
                         "two full bursts issued")
    await ClockCycles(dut.clk_i, 20)
    assert int(dut.b_count_o.value) == 0 and int(dut.bus_err_o.value) == 0
    await bench.set_arm(0)
    return bench.arm_log[-1][0]


def check_failed_session(bench, pred, session, glb, wr_ptr_frozen):
    """Memory below the frozen wr_ptr_o holds the first acknowledged records."""
    records, dropped, ambiguous = session.written(bench.responses(session.arm_cycle))
    assert dropped == 0 and not ambiguous
    written = (wr_ptr_frozen - glb.ring_base) // 8
    assert written == 16 * BURSTS_BEFORE_DISARM, f"{written} records acknowledged"
    got = bench.read_ring(glb, wr_ptr_frozen, False)
    if got != records[:written]:
        bench.report_mismatch(got, records[:written])
    assert got == records[:written], "memory below wr_ptr_o differs from the prediction"
    bench.check_trig(pred, session.arm_cycle)


def check_busy(bench, pred, first):
    busy = bench.levels("busy_o", pred.end_cycle)
    for n in range(first, pred.end_cycle + 1):
        assert busy[n] == pred.ctrl[n]["busy"], \
            f"cycle {n}: busy_o {busy[n]}, model {pred.ctrl[n]['busy']}"


@cocotb.test()
async def test_request_in_flush_dropped_at_error(dut):
    """arm_i falls after the trigger and rises again while the flush waits for
    memory; the third response is SLVERR. Cover points: cp_halt_drops_arm,
    cp_axi_err_halt."""
    bench = ProbeBench(dut, "probe-halt-rearm-dropped")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(1_000_000, 8, PAR_NONE, 0)
    await bench.start()
    chans = [pattern_cfg(bench.fmt[0], TRIG)] + [channel_cfg(bench.fmt[c]) for c in (1, 2, 3)]
    glb = GlbCfg(ring_base=0x6000_0000, ring_size=0x4000, pre_depth=4, flush_timeout=0xFFFF)
    # Responses 0 and 1 answer the two full bursts; the flush then issues the
    # rest, and its response fails.
    bench.inject = {bench.b_seen + BURSTS_BEFORE_DISARM: AxiResp.SLVERR}
    disarm = await failing_capture(bench, glb, chans)
    await ClockCycles(dut.clk_i, 30)
    await bench.set_arm(1)
    request = bench.arm_log[-1][0]
    await ClockCycles(dut.clk_i, 60)
    assert int(dut.busy_o.value) == 1 and int(dut.bus_err_o.value) == 0, "flush already over"
    bench.stalls(stall_gen(rng, 0.2), stall_gen(rng, 0.2), stall_gen(rng, 0.3))
    await bench.wait_for(lambda: int(dut.bus_err_o.value) == 1, 5000, "bus_err_o")
    error_seen = bench.cycle_now()
    await ClockCycles(dut.clk_i, 2)
    wr_ptr_frozen = int(dut.wr_ptr_o.value)
    await bench.wait_for(lambda: int(dut.busy_o.value) == 0, 5000, "busy_o low in HALTED")
    aw_halted = int(dut.aw_count_o.value)
    assert aw_halted == int(dut.b_count_o.value), "issued bursts unanswered"
    # arm_i has stayed high since the request: the block stays halted, also with
    # traffic on the lines (HALTED keeps no records).
    traffic = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 6, TRIG)))
               for c in range(4)]
    for _ in range(30):
        await ClockCycles(dut.clk_i, 100)
        assert int(dut.bus_err_o.value) == 1, "bus_err_o cleared with no new rising edge of arm_i"
        assert int(dut.busy_o.value) == 0, "busy_o high: a capture started"
        assert int(dut.wr_ptr_o.value) == wr_ptr_frozen
        assert int(dut.aw_count_o.value) == aw_halted, "burst issued in HALTED"
    for task in traffic:
        await task

    pred = bench.predict(observed_mem=True)
    assert len(pred.sessions) == 1, f"{len(pred.sessions)} arms took effect, expected 1"
    session = pred.sessions[0]
    assert session.flush_cycle == disarm + 1
    assert pred.ctrl[request]["state"] == CAP_FLUSH, "the request did not come in FLUSH"
    bus_err = bench.levels("bus_err_o", pred.end_cycle)
    rise = next(n for n in range(pred.end_cycle + 1) if bus_err[n])
    # bus_err_o read just after an edge may show either side of it.
    assert request < rise <= error_seen + 1
    assert pred.ctrl[rise]["state"] == CAP_FLUSH and pred.ctrl[rise + 1]["state"] == CAP_HALTED
    assert pred.ctrl[pred.end_cycle]["state"] == CAP_HALTED
    assert not bench.bursts_in(rise), "AW issued after the error"
    check_busy(bench, pred, session.arm_cycle)
    check_failed_session(bench, pred, session, glb, wr_ptr_frozen)
    bench.check_axi()
    bench.cover("cp_axi_err_halt")
    bench.cover("cp_halt_drops_arm")

    # A new rising edge re-arms: the flag clears at the arm, a clean capture.
    bench.inject = {}
    bench.random_stalls(0.2, 0.2, 0.2)
    await bench.set_arm(0)
    await ClockCycles(dut.clk_i, 10)
    assert int(dut.bus_err_o.value) == 1, "bus_err_o cleared by arm_i falling"
    clean = GlbCfg(ring_base=0x6100_0FC0, ring_size=0x300, pre_depth=6, flush_timeout=0xFFFF)
    pred, session, _, _ = await run_capture(bench, clean, 2, TRIG, 5, 9, "capture after the halt",
                                            observed_mem=True)
    assert len(pred.sessions) == 2
    arm = session.arm_cycle
    assert arm == bench.arm_log[-2][0], "the new rising edge did not take effect at once"
    assert bench.level("bus_err_o", arm) == 1 and bench.level("bus_err_o", arm + 1) == 0
    assert int(dut.bus_err_o.value) == 0
    check_busy(bench, pred, 0)


@cocotb.test()
async def test_edge_after_halt_kept(dut):
    """The first flush response is DECERR; arm_i rises again after the halt,
    while the other burst still waits for its response: the arm takes effect
    once the writer is idle. Cover points: cp_axi_err_halt."""
    bench = ProbeBench(dut, "probe-halt-rearm-kept")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(1_000_000, 8, PAR_NONE, 0)
    await bench.start()
    chans = [pattern_cfg(bench.fmt[0], TRIG)] + [channel_cfg(bench.fmt[c]) for c in (1, 2, 3)]
    glb = GlbCfg(ring_base=0x6200_0000, ring_size=0x4000, pre_depth=4, flush_timeout=0xFFFF)
    bench.inject = {bench.b_seen: AxiResp.DECERR}
    disarm = await failing_capture(bench, glb, chans)
    await ClockCycles(dut.clk_i, 40)
    # One response, then a long wait for the next one.
    bench.stalls(None, None, slow_gen(rng, 400, 500, 1))
    await bench.wait_for(lambda: int(dut.bus_err_o.value) == 1, 2000, "bus_err_o")
    wr_ptr_frozen = int(dut.wr_ptr_o.value)
    assert wr_ptr_frozen == glb.ring_base, "the failing response moved wr_ptr_o"
    clean = GlbCfg(ring_base=0x6300_0000, ring_size=0x100, pre_depth=3, flush_timeout=0xFFFF)
    chans2 = [channel_cfg(bench.fmt[c]) for c in range(3)] + [pattern_cfg(bench.fmt[3], TRIG)]
    bench.clear_memory(clean.ring_base, clean.ring_size + 64)
    await bench.apply(chans2, clean)
    await bench.set_arm(1)
    edge = bench.arm_log[-1][0]
    assert int(dut.obs_wr_idle_o.value) == 0 and int(dut.busy_o.value) == 1, \
        "the second burst was answered already"
    await bench.wait_for(lambda: int(dut.wr_ptr_o.value) == clean.ring_base, 2000,
                         "the capture after the halt started")
    assert int(dut.bus_err_o.value) == 0
    bench.inject = {}
    bench.random_stalls(0.2, 0.2, 0.2)
    pred, session, _, _ = await run_capture(bench, clean, 3, TRIG, 4, 6, "capture after the halt",
                                            chans=chans2, armed=True, observed_mem=True)

    assert len(pred.sessions) == 2
    failed = pred.sessions[0]
    assert failed.flush_cycle == disarm + 1
    bus_err = bench.levels("bus_err_o", pred.end_cycle)
    rise = next(n for n in range(pred.end_cycle + 1) if bus_err[n])
    assert rise < edge and pred.ctrl[edge]["state"] == CAP_HALTED
    last_b = max(bench.b_trace[:BURSTS_BEFORE_DISARM])
    arm = session.arm_cycle
    assert edge < last_b < arm <= last_b + 4, (
        f"edge {edge}, last response of the failed capture {last_b}, arm {arm}")
    assert pred.ctrl[arm + 1]["state"] == CAP_PRETRIG
    assert bench.level("bus_err_o", arm) == 1 and bench.level("bus_err_o", arm + 1) == 0
    assert not bench.bursts_in(rise, arm), "AW issued after the error"
    records, _, _ = failed.written(bench.responses(failed.arm_cycle, arm))
    assert len(records) > 16 * BURSTS_BEFORE_DISARM
    check_busy(bench, pred, 0)
    bench.check_axi()
    bench.cover("cp_axi_err_halt")
