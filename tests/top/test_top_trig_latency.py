"""Trigger latency (target T1) at OVERSAMPLE 16 and 8: trig_o in PULSE mode
against the model's first stop sample tick on every channel, for pattern
(lengths 1 to 4, masked), parity, framing and break triggers, plus a
second-stop framing error that must not retract a pattern trigger: the
spec's one clock at 16x and two at 8x, the same for every case, at most 3.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [{"name": "default"},
                 {"name": "os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}}],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_ODD, TRIG_PULSE, GlbCfg
from top_bench import (OVERSAMPLE, TRIG_DELAY_AFTER_STOP_TICK, TopBench, TxFormat, channel_cfg,
                       trig_delays)

FORMATS = [TxFormat(1_000_000, 8, PAR_EVEN, 0), TxFormat(2_000_000, 8, PAR_ODD, 1),
           TxFormat(1_250_000, 7, PAR_EVEN, 1), TxFormat(500_000, 9, PAR_ODD, 0)]
# Per channel: pattern bytes and masks, then the frames to send.
PATTERNS = [
    ([0x5A], [0xFF]),
    ([0x11, 0x22], [0xFF, 0x0F]),
    ([0x01, 0x02, 0x03], [0x7F, 0x7F, 0x7F]),
    ([0x100, 0x0AA, 0x155, 0x1FF], [0x1FF, 0x0FF, 0x1F0, 0x1FF]),
]


def frames_for(channel):
    pat, _ = PATTERNS[channel]
    fill = [(0x33, "ok"), (0x34, "ok")]
    frames = fill + [(b, "ok") for b in pat]                # pattern hit
    frames += fill + [(0x35, "parity")]                     # parity trigger
    frames += fill + [(0x36, "framing")]                    # framing trigger
    frames += fill + [(0, "break")]                          # break trigger
    frames += fill + [(b, "ok") for b in pat]
    if FORMATS[channel].two_stop:
        # A pattern frame whose second stop bit is low still triggers.
        frames += fill + [(b, "ok") for b in pat[:-1]] + [(pat[-1], "framing2")]
    return frames + fill


@cocotb.test()
async def test_trig_latency(dut):
    """trig_o one fixed delay after the model's first stop sample tick for
    every channel and condition. Cover points: cp_trig_latency."""
    bench = TopBench(dut, "top-trig-latency")
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    chans = []
    for c, fmt in enumerate(FORMATS):
        pat, mask = PATTERNS[c]
        cfg = channel_cfg(fmt, pat_len=len(pat), pat_byte=pat + [0] * (4 - len(pat)),
                          pat_mask=mask + [0] * (4 - len(mask)), trig_parity_en=1,
                          trig_framing_en=1, trig_break_en=1)
        chans.append(cfg)
    glb = GlbCfg(ring_base=0x0800_0000, ring_size=0x2000, pre_depth=4, trig_mode=TRIG_PULSE,
                 flush_timeout=20)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    # Channels one after another, then all together.
    for c in range(4):
        await Timer(3 + 5 * c, unit="ns")
        await bench.send(c, frames_for(c), gap_ns=2000)
    # Then back to back, framing errors included: the receiver needs no idle
    # time after a low stop bit (spec 4.3, LINE_WAIT).
    tasks = [cocotb.start_soon(bench.send(c, frames_for(c))) for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 100)
    await bench.disarm_and_drain()

    pred = bench.predict()
    session = pred.sessions[-1]
    bench.check_trig(pred)
    observed = bench.out_levels(bench.trig_events, pred.end_cycle)
    events = []
    for _, channel, frame in pred.hits():
        if frame.strobe_cycle < session.arm_cycle:
            continue
        kind = "break" if frame.brk else "parity" if frame.parity_err else \
            "framing" if frame.stop1_err else \
            "pattern, stop 2 low" if frame.framing_err else "pattern"
        events.append((frame.stop_tick_cycle, channel, kind))
    measured, crowded = trig_delays(observed, [tick for tick, _, _ in events])
    delays = {}
    for tick, channel, kind in events:
        if tick in crowded:
            continue
        assert measured[tick] is not None, \
            f"ch{channel} {kind}, first stop sample tick {tick}: trig_o did not rise"
        delays.setdefault(measured[tick], set()).add((channel, kind))
    kinds_seen = {(channel, kind) for _, channel, kind in events}
    for c in range(4):
        for kind in ("pattern", "parity", "framing", "break"):
            assert (c, kind) in kinds_seen, f"ch{c}: no {kind} trigger seen"
        if FORMATS[c].two_stop:
            assert (c, "pattern, stop 2 low") in kinds_seen, f"ch{c}: no second-stop case"
    assert len(delays) == 1, f"trigger delay differs between cases: {delays}"
    delay = next(iter(delays))
    # Events too close to an earlier one to be measured alone: trig_o is
    # high that same delay after their tick.
    for tick, channel, kind in events:
        if tick in crowded:
            assert observed[tick + delay], f"ch{channel} {kind}: trig_o low {delay} after {tick}"
    dut._log.info("T1 latency: %d clocks after the first stop sample tick at OVERSAMPLE %d "
                  "(%d events, %d measured alone, %d cases)", delay, OVERSAMPLE, len(events),
                  len(measured), len(delays[delay]))
    assert delay == TRIG_DELAY_AFTER_STOP_TICK, \
        f"T1: {delay} clocks, the spec states {TRIG_DELAY_AFTER_STOP_TICK} at {OVERSAMPLE}x"
    assert delay <= 3, f"T1: {delay} clocks, the requirement's limit is 3"
    bench.cover("cp_trig_latency")
    bench.check_session(session, glb)
    bench.check_axi()
