"""Adoption at every idle point at the top level (spec 2.3): channel 0 is held
low in a break while channels 2 and 3 run; an apply gives channel 0 a new
format, which it adopts in BREAK_WAIT, and the frames after its line idles
decode under that format. Channel 1 is disabled by the same apply while its
line is held low and gives no record from then on. Channels 2 and 3, whose
settings the apply leaves unchanged, keep every record. Memory, trig_o and
sigrok-cli's decode against the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, TS_SYNC_LATENCY, GlbCfg, Record
from model.rx_model import BREAK_WAIT, RxModel
from top_bench import ACC_W, OVERSAMPLE, TopBench, TxFormat, channel_cfg, stall_gen

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(1_000_000, 8, PAR_NONE, 0),
           TxFormat(1_250_000, 8, PAR_EVEN, 0), TxFormat(2_000_000, 6, PAR_ODD, 1)]
CH0_NEW = TxFormat(500_000, 7, PAR_EVEN, 1)
TS_MASK = (1 << 40) - 1


@cocotb.test()
async def test_cfg_idle_points(dut):
    """Break held on channel 0 and channel 1, apply during it (new format on
    channel 0, disable on channel 1, channels 2 and 3 unchanged), traffic on
    channels 2 and 3 throughout. Cover points: cp_cfg_adopt_break_wait (top),
    cp_cfg_disable_low_line (top), cp_cfg_unchanged_midframe (top)."""
    bench = TopBench(dut, "top-cfg-idle-points")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.stalls(stall_gen(rng, 0.2), stall_gen(rng, 0.2), stall_gen(rng, 0.2))

    def config(ch0_fmt, ch1_enable):
        chans = [channel_cfg(ch0_fmt), channel_cfg(FORMATS[1], enable=ch1_enable),
                 channel_cfg(FORMATS[2], pat_len=2, pat_byte=[0x12, 0x34, 0, 0],
                             pat_mask=[0xFF, 0xFF, 0, 0]),
                 channel_cfg(FORMATS[3], trig_break_en=1)]
        return chans

    glb = GlbCfg(ring_base=0x0200_0000, ring_size=0x8000, pre_depth=32, flush_timeout=30)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(config(FORMATS[0], 1), glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(7, unit="ns")
    await bench.send(3, [(0, "break")])            # trigger: the rest goes to memory
    running = True
    sent = {2: [], 3: []}

    async def background(channel):
        fmt = bench.fmt[channel]
        while running:
            frames = [(rng.randrange(1 << fmt.data_bits), "ok") for _ in range(3)]
            if channel == 2 and rng.random() < 0.4:
                frames[1:] = [(0x12, "ok"), (0x34, "ok")]
            sent[channel] += [d for d, _ in frames]
            await bench.send(channel, frames, gap_ns=rng.choice([0, 0, 700, 3000]))

    tasks = [cocotb.start_soon(background(c)) for c in (2, 3)]
    await bench.send(0, [(rng.randrange(256), "ok") for _ in range(4)])
    await bench.send(1, [(rng.randrange(256), "ok") for _ in range(3)])
    # Both lines low: each channel records one break and waits in BREAK_WAIT.
    dut.line0_i.value = 0
    dut.line1_i.value = 0
    await Timer(25_000, unit="ns")                 # 25 bit times at 1 Mbaud
    await bench.apply(config(CH0_NEW, 0), glb)
    apply_cycle = bench.apply_log[-1][0]
    await Timer(20_000, unit="ns")
    dut.line0_i.value = 1
    await Timer(5_000, unit="ns")
    dut.line1_i.value = 1
    # Channel 0 under its new format after a bit time of idle line (2 us).
    await Timer(6_000, unit="ns")
    bench.set_format(0, CH0_NEW)
    ch0_new = [(rng.randrange(1 << 7), "ok") for _ in range(8)] + [(0x55, "parity")] + \
        [(rng.randrange(1 << 7), "ok") for _ in range(3)]
    ch1_late = [(rng.randrange(256), "ok") for _ in range(5)]
    ch1_task = cocotb.start_soon(bench.send(1, ch1_late, gap_ns=1500))
    await bench.send(0, ch0_new)
    await ch1_task
    running = False
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()

    pred = bench.predict()
    session = pred.sessions[-1]
    records = bench.check_session(session, glb)
    bench.check_trig(pred)
    bench.check_axi()
    pend = apply_cycle + 1
    # Adoption at once on every channel: 0 and 1 in BREAK_WAIT, 2 and 3
    # unchanged (in any state).
    per_ch = bench.transitions()
    for c in range(4):
        assert pend in pred.adopt_cycles[c], (
            f"ch{c}: model adoptions {pred.adopt_cycles[c]} miss cycle {pend}")
    for c in (0, 1):
        model = RxModel(OVERSAMPLE, ACC_W)
        for cycle, chans, _ in bench.apply_log:
            model.set_cfg(cycle + 1, chans[c])
        model.run(per_ch[c], pred.end_cycle)
        assert model.engine.state_at(pend) == BREAK_WAIT, f"ch{c}: apply not in BREAK_WAIT"
        index = model.adopt_cycles.index(pend)
        assert model.adopt_changed[index], f"ch{c}: the apply changed nothing"
    recs = [Record.unpack(r) for r in session.expected]
    # Channel 0: its frames, one break, then the new format's frames as sent.
    ch0 = pred.frames[0]
    before = [f for f in ch0 if f.start_cycle < pend]
    after = [f for f in ch0 if f.start_cycle > pend]
    assert [f.brk for f in before[-1:]] == [1] and sum(f.brk for f in before) == 1
    assert [(f.data, f.parity_err) for f in after] == [
        (d, int(k == "parity")) for d, k in ch0_new], "ch0: new format not decoded as sent"
    assert all(f.cfg.data_bits == 7 and f.cfg.two_stop == 1 for f in after)
    # Channel 1: a break before the apply, nothing after it.
    ch1 = pred.frames[1]
    assert ch1 and ch1[-1].brk and all(f.start_cycle < pend for f in ch1), \
        "ch1: a record after the disable"
    ch1_recs = [r for r in recs if r.channel == 1]
    assert len(ch1_recs) == len(ch1) and ch1_recs[-1].brk
    # Channels 2 and 3: every frame sent is a record, before and after.
    for c in (2, 3):
        mask = (1 << FORMATS[c].data_bits) - 1
        got = [f.data for f in pred.frames[c] if not f.brk]
        assert got == [d & mask for d in sent[c]], f"ch{c}: frames differ from those sent"
    mid_frame = [c for c in (2, 3)
                 if any(f.start_cycle < pend < f.done_cycle for f in pred.frames[c])]
    dut._log.info("channels in a frame at the apply (unchanged settings): %s", mid_frame)
    in_memory = {c: sum(1 for r in recs if r.channel == c) for c in range(4)}
    dut._log.info("records in memory per channel: %s; apply in cycle %d", in_memory,
                  apply_cycle)
    # sigrok-cli: channels 2 and 3 all session, channel 0 from the new format on.
    bench.sigrok_check(pred, records, [2, 3], strict_channels=[2, 3])
    # from the idle line before the first new-format start edge (the filtered
    # start comes a few ticks after the edge on rx_i)
    new_from = min(f.start_cycle for f in after) - 150
    new_ts = {(f.ts - TS_SYNC_LATENCY) & TS_MASK for f in after}
    ch0_new_recs = [r for r in records if Record.unpack(r).channel == 0
                    and Record.unpack(r).ts in new_ts]
    assert len(ch0_new_recs) == len(after)
    checked = bench.sigrok_check(pred, ch0_new_recs, [0], strict_channels=[], from_cycle=new_from)
    assert checked == len(after)
    bench.cover("cp_cfg_adopt_break_wait")
    bench.cover("cp_cfg_disable_low_line")
    bench.cover("cp_cfg_unchanged_midframe")
