"""Breaks and long breaks on all four channels at once, every channel with
two stop bits, break triggers enabled; one channel disabled (enable 0) while
the others run, and re-enabled while its line is held low. Memory and trig_o
against the models; one record per break, none from a disabled channel.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, Record
from probe_bench import GlbCfg, ProbeBench, TxFormat, channel_cfg
from probe_capture import good_frames

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 1), TxFormat(1_250_000, 7, PAR_EVEN, 1),
           TxFormat(2_000_000, 9, PAR_ODD, 1), TxFormat(500_000, 5, PAR_NONE, 1)]
OFF_CH = 2


@cocotb.test()
async def test_breaks_and_disabled_channel(dut):
    """Cover points: cp_rx_break, cp_cfg_apply_midframe."""
    bench = ProbeBench(dut, "probe-breaks")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.random_stalls(0.3, 0.3, 0.3)
    chans = [channel_cfg(FORMATS[c], trig_break_en=1) for c in range(4)]
    glb = GlbCfg(ring_base=0x7800_0000, ring_size=8 * 1024, pre_depth=8, flush_timeout=50)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)

    def frame_ns(c):
        return 14 * bench.bit_ns(c)

    async def all_channels(make):
        tasks = [cocotb.start_soon(make(c)) for c in range(4)]
        for task in tasks:
            await task

    async def traffic(c, count=3):
        await bench.send(c, good_frames(rng, bench.fmt[c], count, None), gap_ns=rng.choice([0, 900]))

    async def short_break(c):
        await bench.send(c, [(0, "break")])

    async def long_break(c, frames=None):
        frames = frames or rng.randint(3, 12)
        await bench.hold_low(c, frames * frame_ns(c))
        await Timer(2 * bench.bit_ns(c), unit="ns")

    await all_channels(traffic)
    await all_channels(short_break)                 # the first break is the trigger
    await all_channels(traffic)
    await all_channels(lambda c: long_break(c, 6))  # all start together
    await all_channels(traffic)
    await all_channels(long_break)                  # random lengths, overlapping
    await all_channels(short_break)                 # right after a long break

    # Disable one channel while its line and the others run.
    off = [replace_enable(ch, 0) if c == OFF_CH else ch for c, ch in enumerate(chans)]
    running = cocotb.start_soon(all_channels(lambda c: traffic(c, 6)))
    await Timer(3 * frame_ns(OFF_CH) + 777, unit="ns")
    await bench.apply(off, glb)
    await running
    await all_channels(short_break)
    await all_channels(long_break)
    await all_channels(traffic)
    # Re-enable while the disabled channel's line is low: a disabled channel
    # is at an idle point in every cycle and adopts at once, but it waits in
    # LINE_WAIT for the line to rise (spec 2.3, 4.3): this break gives no record.
    low = cocotb.start_soon(bench.hold_low(OFF_CH, 8 * frame_ns(OFF_CH)))
    await Timer(2 * frame_ns(OFF_CH), unit="ns")
    await bench.apply(chans, glb)
    reenable_cycle = bench.apply_log[-1][0]
    await low
    await Timer(3 * bench.bit_ns(OFF_CH), unit="ns")
    await all_channels(traffic)
    await all_channels(short_break)
    await all_channels(traffic)
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()
    await bench.wait_sources()

    pred = bench.predict()
    assert len(pred.sessions) == 1
    session = pred.sessions[0]
    records, dropped, _ = session.written(bench.responses(session.arm_cycle))
    assert dropped == 0
    bench.check_ring(glb, records, int(dut.wr_ptr_o.value), int(dut.wrap_o.value), "capture")
    bench.check_trig(pred)
    bench.check_axi()

    # Independent counts: one break record per break sent while enabled.
    adopts = pred.adopt_cycles[OFF_CH]
    off_from = next(a for a in adopts if a > bench.apply_log[-2][0])
    if off_from > bench.apply_log[-2][0] + 1:
        # Adopted later than an idle channel would (a+1): the apply came mid-frame.
        bench.cover("cp_cfg_apply_midframe")
    on_from = next(a for a in adopts if a > reenable_cycle)
    low_start = next(bench.rx_cycle(t) for t, _, _, kind in reversed(bench.tx_log[OFF_CH])
                     if kind == "long_break")
    low_end = low_start + 8 * frame_ns(OFF_CH) // 20
    assert on_from == reenable_cycle + 1, \
        f"ch{OFF_CH} (disabled, idle) adopted in cycle {on_from}, the apply was in {reenable_cycle}"
    off_recs = sorted(r.ts + session.arm_cycle + 2 for r in
                      (Record.unpack(x) for x in records) if r.channel == OFF_CH)
    first_after = next((cyc for cyc in off_recs if cyc > on_from), None)
    assert first_after is not None and first_after > low_end, (
        f"ch{OFF_CH}: first record after the re-enable starts in cycle {first_after}, the line "
        f"was low until {low_end}")
    recs = [Record.unpack(r) for r in records]
    for c in range(4):
        sent = [(bench.rx_cycle(t), kind) for t, _, _, kind in bench.tx_log[c]
                if kind in ("break", "long_break")]
        if c == OFF_CH:
            sent = [(t, k) for t, k in sent if t < off_from or t > on_from]
        got = [r for r in recs if r.channel == c and r.brk]
        assert all(r.data == 0 and not r.parity_err and not r.framing_err for r in got)
        # The capture starts at the first break, which is the trigger itself.
        assert len(got) == len(sent), f"ch{c}: {len(got)} break records, {len(sent)} breaks sent"
        errors = [r for r in recs if r.channel == c and (r.parity_err or r.framing_err)]
        assert not errors, f"ch{c}: error records {errors[:3]}"
    bench.cover("cp_rx_break")
    off_window = [r for r in recs if r.channel == OFF_CH
                  and off_from + 1 < (r.ts + session.arm_cycle + 2) < on_from]
    assert not off_window, f"records from the disabled channel: {off_window[:3]}"
    sent_while_off = [t for t, _, _, _ in bench.tx_log[OFF_CH]
                      if off_from < bench.rx_cycle(t) < on_from]
    assert len(sent_while_off) >= 8, "the disabled channel was not driven while disabled"
    dut._log.info("ch%d disabled from cycle %d to %d, %d frames sent meanwhile; %d records",
                  OFF_CH, off_from, on_from, len(sent_while_off), len(records))


def replace_enable(ch, enable):
    from dataclasses import replace
    return replace(ch, enable=enable)
