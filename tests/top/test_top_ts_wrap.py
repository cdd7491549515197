"""The 40-bit timestamp wrap (spec 4.4, 6.2): after the arm the testbench
deposits the controller's time-base counter a little below 2^40, so that the
records of every channel fall on both sides of the wrap. Memory, trig_o and
the sigrok-cli decode against the models (given the same deposit); per
channel the timestamps are in order modulo 2^40 and at least one channel
wraps between two of its records.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.ot_types import PAR_NONE, PAR_ODD, TS_W, Record
from top_bench import GlbCfg, TopBench, TxFormat, channel_cfg

TS_TOP = 1 << TS_W
FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(2_000_000, 8, PAR_ODD, 0),
           TxFormat(1_250_000, 7, PAR_NONE, 1), TxFormat(2_500_000, 9, PAR_NONE, 0)]
TRIGGER_BYTE = 0x44
WRAP_AFTER = 3000       # clocks from the deposit to the wrap


@cocotb.test()
async def test_ts_wrap(dut):
    """Records on both sides of the 2^40 wrap, trigger before it, memory against the
    models. Cover points: cp_ts_wrap."""
    bench = TopBench(dut, "top-ts-wrap")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.random_stalls(0.2, 0.2, 0.2)
    chans = [channel_cfg(fmt) for fmt in FORMATS]
    chans[1].pat_len = 1
    chans[1].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[1].pat_mask = [0xFF, 0, 0, 0]
    glb = GlbCfg(ring_base=0x0800_0000, ring_size=0x1000, pre_depth=6, flush_timeout=20)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 20)
    # The counter jumps to 2^40 - 3000: the pre-trigger traffic, the trigger and
    # the start of the post-trigger traffic fall before the wrap, the rest after it. A deposit at a falling edge holds for the
    # rest of that cycle and counts on from the next edge.
    # The harness turns the controller's assertions off around the deposit
    # only (its counter-step assertion cannot hold across it).
    await FallingEdge(dut.clk_i)
    dut.ts_deposit_i.value = 1
    await FallingEdge(dut.clk_i)
    deposit = TS_TOP - WRAP_AFTER
    dut.u_dut.u_capture_path.u_capture_ctrl.ts_q.value = deposit
    bench.ts_deposits.append((bench.cycle_now(), deposit))
    await ClockCycles(dut.clk_i, 2)
    await FallingEdge(dut.clk_i)
    dut.ts_deposit_i.value = 0
    assert int(dut.u_dut.u_capture_path.u_capture_ctrl.ts_q.value) == deposit + 2, "the deposit did not hold"
    filler = [v for v in range(256) if v != TRIGGER_BYTE]
    tasks = [cocotb.start_soon(bench.send(c, [(rng.choice(filler) & ((1 << FORMATS[c].data_bits) - 1),
                                               "ok") for _ in range(3)]))
             for c in range(4)]
    for task in tasks:
        await task
    await bench.send(1, [(TRIGGER_BYTE, "ok")])
    tasks = [cocotb.start_soon(bench.send(c, [(rng.choice(filler) & ((1 << FORMATS[c].data_bits) - 1),
                                               "ok") for _ in range(12)],
                                          gap_ns=rng.choice([0, 400])))
             for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 100)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session = pred.sessions[-1]
    wrap_cycle = bench.ts_deposits[-1][0] + WRAP_AFTER
    assert pred.ctrl[wrap_cycle]["ts"] == 0, "model time base does not wrap where expected"
    records = bench.check_session(session, glb)
    bench.check_trig(pred, session.arm_cycle)
    bench.check_axi()
    wrapped_channels = []
    for c in range(4):
        stamps = [Record.unpack(r).ts for r in records if Record.unpack(r).channel == c]
        assert len(stamps) >= 4, f"ch{c}: only {len(stamps)} records"
        # Order modulo 2^40: each record starts after the one before it, by less
        # than half the range.
        for a, b in zip(stamps, stamps[1:]):
            step = (b - a) % TS_TOP
            assert 0 < step < TS_TOP // 2, f"ch{c}: timestamps {a:#x} then {b:#x} out of order"
        if any(b < a for a, b in zip(stamps, stamps[1:])):
            wrapped_channels.append(c)
        assert any(ts >= deposit for ts in stamps) and any(ts < 4 * WRAP_AFTER for ts in stamps), \
            f"ch{c}: records not on both sides of the wrap: {[hex(t) for t in stamps]}"
    dut._log.info("timestamps wrap between records on channels %s", wrapped_channels)
    assert wrapped_channels == [0, 1, 2, 3]
    bench.cover("cp_ts_wrap")
    bench.sigrok_check(pred, records, range(4), strict_channels=range(4))
