"""An apply that leaves a channel's settings unchanged does not disturb it
(spec 2.3): a four-byte pattern on channel 0 whose bytes straddle two applies
that change channel 2 and the global part, one of them during a channel-0
frame, still fires trig_o the spec's delay after the model's first stop
sample tick of its last byte; the model, memory and sigrok-cli's decode agree.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, GlbCfg, Record
from model.rx_model import HUNT, BREAK_WAIT, LINE_WAIT, RxModel
from top_bench import (ACC_W, OVERSAMPLE, TRIG_DELAY_AFTER_STOP_TICK, TopBench, TxFormat,
                       channel_cfg, stall_gen)

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(1_250_000, 7, PAR_ODD, 1),
           TxFormat(500_000, 8, PAR_EVEN, 0), TxFormat(2_000_000, 8, PAR_NONE, 0)]
PATTERN = [0xA1, 0xB2, 0xC3, 0xD4]


@cocotb.test()
async def test_cfg_unchanged(dut):
    """Pattern across two applies that change only channel 2 and the global
    part. Cover points: cp_cfg_unchanged_history (top),
    cp_cfg_unchanged_midframe (top), cp_trig_latency (across applies)."""
    bench = TopBench(dut, "top-cfg-unchanged")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), stall_gen(rng, 0.3))

    def config(ch2_variant):
        chans = [channel_cfg(f) for f in FORMATS]
        chans[0].pat_len = 4
        chans[0].pat_byte = list(PATTERN)
        chans[0].pat_mask = [0xFF] * 4
        # Channel 2 changes fields that no frame sent here triggers on.
        chans[2].idle_gap = ch2_variant
        chans[2].trig_parity_en = ch2_variant % 2
        return chans

    glbs = [GlbCfg(ring_base=0x0300_0000, ring_size=0x4000, pre_depth=16, flush_timeout=25),
            GlbCfg(ring_base=0x0400_0000, ring_size=0x2000, pre_depth=3, flush_timeout=0),
            GlbCfg(ring_base=0x0500_0000, ring_size=0x1000, pre_depth=7, flush_timeout=99)]
    bench.clear_memory(glbs[0].ring_base, glbs[0].ring_size)
    await bench.apply(config(0), glbs[0])
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(11, unit="ns")
    running = True

    async def background(channel):
        fmt = bench.fmt[channel]
        while running:
            frames = [(rng.randrange(1 << fmt.data_bits), "ok") for _ in range(2)]
            await bench.send(channel, frames, gap_ns=rng.choice([0, 900, 4000]))

    tasks = [cocotb.start_soon(background(c)) for c in (1, 2, 3)]
    await bench.send(0, [(0x11, "ok"), (0x22, "ok")], gap_ns=1500)
    await bench.send(0, [(PATTERN[0], "ok")], gap_ns=1500)
    # Apply 1 in the middle of the second pattern byte's frame.
    sender = cocotb.start_soon(bench.send(0, [(PATTERN[1], "ok")], gap_ns=1000))
    await Timer(1000 + 4300, unit="ns")
    await bench.apply(config(1), glbs[1])
    mid_apply = bench.apply_log[-1][0]
    await sender
    await bench.send(0, [(PATTERN[2], "ok")], gap_ns=800)
    # Apply 2 with channel 0 idle, between the third and the fourth byte.
    await Timer(1500, unit="ns")
    await bench.apply(config(2), glbs[2])
    idle_apply = bench.apply_log[-1][0]
    await Timer(1500, unit="ns")
    await bench.send(0, [(PATTERN[3], "ok")])
    await bench.send(0, [(0x33, "ok"), (0x44, "ok")], gap_ns=1200)
    running = False
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()

    pred = bench.predict()
    session = pred.sessions[-1]
    # The global part is the one latched at the arm: the first.
    records = bench.check_session(session, glbs[0])
    bench.check_trig(pred)
    bench.check_axi()
    # Channel 0 adopted both applies at once and unchanged; channel 2 changed.
    per_ch = bench.transitions()
    for c, want_changed in ((0, False), (2, True)):
        model = RxModel(OVERSAMPLE, ACC_W)
        for cycle, chans, _ in bench.apply_log:
            model.set_cfg(cycle + 1, chans[c])
        model.run(per_ch[c], pred.end_cycle)
        for applied in (mid_apply, idle_apply):
            adopt = next(a for a in model.adopt_cycles if a > applied)
            changed = model.adopt_changed[model.adopt_cycles.index(adopt)]
            assert changed == want_changed, f"ch{c}: apply in {applied} changed {changed}"
            if c == 0:
                assert adopt == applied + 1, f"ch0: apply in {applied} adopted in {adopt}"
            else:
                assert model.engine.state_at(adopt) in (HUNT, BREAK_WAIT, LINE_WAIT)
        if c == 0:
            inside = [f for f in pred.frames[0] if f.start_cycle < mid_apply + 1 < f.done_cycle]
            assert inside and inside[0].data == PATTERN[1], "apply 1 not inside byte 2's frame"
    # The pattern fired on its last byte: trig_o a fixed delay after its first
    # stop sample tick (spec 5.2).
    hits = [h for h in pred.hits() if h[0] >= session.arm_cycle]
    assert hits, "model: no trigger"
    strobe, channel, frame = hits[0]
    assert (channel, frame.data) == (0, PATTERN[3]), f"first trigger {channel} {frame.data:#x}"
    assert strobe > idle_apply, "the last byte came before the second apply"
    observed = bench.out_levels(bench.trig_events, pred.end_cycle)
    tick = frame.stop_tick_cycle
    rise = next(n for n in range(tick, pred.end_cycle) if observed[n])
    assert rise == tick + TRIG_DELAY_AFTER_STOP_TICK, \
        f"trig_o rose in cycle {rise}, model's first stop sample tick {tick}"
    dut._log.info("pattern across two applies: first stop sample tick in cycle %d, trig_o from "
                  "%d (%d clocks)", tick, rise, rise - tick)
    trig_recs = [Record.unpack(r) for r in session.expected if Record.unpack(r).trigger]
    assert [(r.channel, r.data) for r in trig_recs][:1] == [(0, PATTERN[3])]
    bench.sigrok_check(pred, records, range(4), strict_channels=range(4))
    bench.cover("cp_cfg_unchanged_history")
    bench.cover("cp_cfg_unchanged_midframe")
    bench.cover("cp_trig_latency")
