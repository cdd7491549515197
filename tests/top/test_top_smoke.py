"""Directed smoke test of odeon_trig through every unit: configure four
channels with different formats, arm, pre-trigger traffic, a two-byte pattern
trigger, post-trigger traffic that wraps the memory ring, disarm and flush;
memory, trig_o and sigrok-cli's decode are checked against the models.
The same traffic runs on builds at ACC_W 32 and 16, the legal range's ends,
with every increment computed from its rate at that width (at 32 the bits
above 24 carry the rate) and the models run at the same ACC_W.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [{"name": "default"},
                 {"name": "acc_w32", "parameters": {"ACC_W": 32}},
                 {"name": "acc_w16", "parameters": {"ACC_W": 16}}],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import ACC_W as ACC_W_DEFAULT
from model.ot_types import Record, baud_inc_for
from top_bench import (ACC_W, OVERSAMPLE, PAR_EVEN, PAR_NONE, PAR_ODD, GlbCfg, TopBench,
                       TxFormat, channel_cfg, stall_gen)

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(2_000_000, 7, PAR_EVEN, 0),
           TxFormat(500_000, 8, PAR_ODD, 1), TxFormat(1_250_000, 9, PAR_NONE, 0)]
PATTERN = [0x41, 0x42]


@cocotb.test()
async def test_smoke(dut):
    """Arm, pre-trigger records, pattern trigger, post-trigger records, a
    memory ring wrap, disarm, flush, sigrok-cli cross-check.
    Cover points: cp_trig_latency (one pattern only), cp_acc_w_top."""
    bench = TopBench(dut, "top-smoke" if ACC_W == ACC_W_DEFAULT else f"top-acc-w{ACC_W}")
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    rng = bench.rng
    bench.stalls(stall_gen(rng, 0.2), stall_gen(rng, 0.2), stall_gen(rng, 0.2))
    chans = [channel_cfg(fmt) for fmt in FORMATS]
    for cfg, fmt in zip(chans, FORMATS):
        assert cfg.baud_inc == baud_inc_for(fmt.baud, OVERSAMPLE, acc_w=ACC_W)
        assert 0 < cfg.baud_inc < (1 << ACC_W)
        if ACC_W == 32:
            assert cfg.baud_inc >> 24, "the increment does not use the bits above 24"
    chans[0].pat_len = 2
    chans[0].pat_byte = PATTERN + [0, 0]
    chans[0].pat_mask = [0xFF, 0xFF, 0, 0]
    glb = GlbCfg(ring_base=0x4000_0100, ring_size=48 * 8, pre_depth=8, flush_timeout=40)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await Timer(13, unit="ns")

    def payload(count, avoid=0x41):
        return [(v if v != avoid else 0x40, "ok") for v in (rng.randrange(256) for _ in range(count))]

    # Pre-trigger traffic on every channel, then the pattern on channel 0.
    senders = [cocotb.start_soon(bench.send(c, payload(12), gap_ns=rng.choice([0, 3000])))
               for c in range(1, 4)]
    await bench.send(0, payload(14))
    await bench.send(0, [(PATTERN[0], "ok"), (PATTERN[1], "ok")])
    for task in senders:
        await task
    # Post-trigger traffic, enough to wrap the 48-record memory ring.
    senders = [cocotb.start_soon(bench.send(c, payload(20))) for c in range(4)]
    for task in senders:
        await task
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()

    pred = bench.predict()
    assert len(pred.sessions) == 1
    session = pred.sessions[0]
    assert session.trigger_cycle is not None, "model saw no trigger"
    records = bench.check_session(session, glb)
    assert len(session.retained) == 8
    assert int(dut.wrap_o.value) == 1
    bench.check_trig(pred)
    bench.check_axi()
    hits = [h for h in pred.hits() if h[0] >= session.arm_cycle]
    strobe = hits[0][0]
    rise = next(n for n in range(strobe, pred.end_cycle)
                if bench.out_levels(bench.trig_events, pred.end_cycle)[n])
    dut._log.info("ACC_W %d: T1 latency %d clocks", ACC_W, rise - strobe)
    assert rise - strobe == 1
    # The model read what was sent (a check of the bench itself).
    for c in range(4):
        sent = [data & ((1 << fmt.data_bits) - 1) for _, fmt, data, kind in bench.tx_log[c]]
        got = [f.data for f in pred.frames[c]]
        assert got == sent, f"ch{c}: model decoded {got}, sent {sent}"
    trig_recs = [Record.unpack(r) for r in session.expected if Record.unpack(r).trigger]
    assert [(r.channel, r.data) for r in trig_recs] == [(0, PATTERN[1])]
    bench.sigrok_check(pred, records, range(4), strict_channels=range(4))
    if ACC_W != ACC_W_DEFAULT:
        bench.cover("cp_acc_w_top")
