"""Trigger on the n-th event (spec 5.3): trig_count 1, 2 and 300 with pattern,
parity, framing and break events on all four channels (at OVERSAMPLE 8:
trig_count 2 only). trig_o against the controller model in every cycle, T1
measured from the model's first stop sample tick of each firing event (the
spec's one clock at 16x, two at 8x, the same for every count and channel),
the trigger flag only on records whose hit was part of a firing event,
memory against the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [{"name": "default"},
                 {"name": "os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}}],
    "timeout_s": 1200,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, TRIG_LEVEL, TRIG_PULSE, Record
from top_bench import (OVERSAMPLE, TRIG_DELAY_AFTER_STOP_TICK, GlbCfg, TopBench, TxFormat,
                       channel_cfg, trig_delays)

FORMATS = [TxFormat(2_000_000, 8, PAR_NONE, 0), TxFormat(2_500_000, 7, PAR_EVEN, 0),
           TxFormat(2_000_000, 8, PAR_EVEN, 1), TxFormat(1_250_000, 9, PAR_NONE, 1)]
PATTERNS = [0x5A, 0x21, 0x3C, 0x1A5]
# (trig_count, mode, frames per channel); 8x repeats one count for T1 only.
CASES = [(1, TRIG_PULSE, 12), (2, TRIG_PULSE, 12), (0, TRIG_LEVEL, 8), (2, TRIG_LEVEL, 10),
         (300, TRIG_PULSE, 260)]
if OVERSAMPLE == 8:
    CASES = [(2, TRIG_PULSE, 12)]


def frames_for(rng, channel, count):
    """count frames with about one trigger event in three (pattern, parity,
    framing, break where the format has them)."""
    fmt = FORMATS[channel]
    kinds = ["pattern", "ok", "ok"] + (["parity"] if fmt.parity != PAR_NONE else []) + \
        ["framing", "break"]
    out = []
    for _ in range(count):
        kind = rng.choice(kinds)
        if kind == "pattern":
            out.append((PATTERNS[channel], "ok"))
        elif kind == "ok":
            data = rng.randrange(1 << fmt.data_bits)
            out.append((data if data != PATTERNS[channel] else 0x11, "ok"))
        else:
            out.append((rng.randrange(1, 1 << fmt.data_bits), kind))
    return out


def event_list(pred, session, last_cycle):
    """[(cycle, {channels})] of the trigger events of a session, from the model's
    frames: cycles with some hit while capturing (the controller's event, in
    the stop strobe cycle); and the first stop sample tick of each."""
    cycles, ticks = {}, {}
    for c, frames in enumerate(pred.frames):
        for frame in frames + pred.dropped[c]:
            if frame.strobe_cycle > session.arm_cycle and frame.strobe_cycle <= last_cycle \
                    and getattr(frame, "hit", 0) and pred.ctrl[frame.strobe_cycle]["capture"]:
                cycles.setdefault(frame.strobe_cycle, set()).add(c)
                ticks.setdefault(frame.strobe_cycle, set()).add(frame.stop_tick_cycle)
    assert all(len(found) == 1 for found in ticks.values()), \
        f"model: one strobe cycle after different stop sample ticks: {ticks}"
    return sorted(cycles.items()), {cycle: min(found) for cycle, found in ticks.items()}


@cocotb.test()
async def test_trig_count(dut):
    """trig_count 1, 2, 300 (and 0 reading as 1), LEVEL and PULSE, events on every
    channel, back to back and spread. Cover points: cp_trig_nth, cp_trig_latency."""
    bench = TopBench(dut, "top-trig-count")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    chans = [channel_cfg(fmt, pat_len=1, pat_byte=[PATTERNS[c], 0, 0, 0],
                         pat_mask=[0x1FF, 0, 0, 0], trig_parity_en=1, trig_framing_en=1,
                         trig_break_en=1) for c, fmt in enumerate(FORMATS)]
    delays = {}
    crowded_checks = []   # (tick, count) of events too close to an earlier one
    alone = 0
    for n, mode, frames_per_ch in CASES:
        glb = GlbCfg(ring_base=0x0500_0000, ring_size=0x8000, pre_depth=8, trig_mode=mode,
                     flush_timeout=10, trig_count=n)
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(rng.randrange(1, 20), unit="ns")
        tasks = [cocotb.start_soon(bench.send(c, frames_for(rng, c, frames_per_ch),
                                              gap_ns=rng.choice([0, 0, 900])))
                 for c in range(4)]
        for task in tasks:
            await task
        await ClockCycles(dut.clk_i, 100)
        await bench.disarm_and_drain(max_cycles=60000)
        pred = bench.predict()
        session = pred.sessions[-1]
        last = session.flush_cycle or pred.end_cycle
        events, stop_ticks = event_list(pred, session, last)
        need = max(n, 1)
        assert len(events) >= need, f"trig_count {n}: only {len(events)} events sent"
        firing_cycle, firing_chs = events[need - 1]
        # The model's controller agrees with the event list built from its frames.
        model_firing = [k for k in range(session.arm_cycle, last + 1) if pred.ctrl[k]["firing"]]
        assert model_firing and model_firing[0] == firing_cycle, (
            f"trig_count {n}: model fires first in cycle {model_firing[:1]}, "
            f"the {need}-th event is in cycle {firing_cycle}")
        assert model_firing == [cyc for cyc, _ in events[need - 1:]]
        bench.check_trig(pred, session.arm_cycle)
        # T1: trig_o's rise after the first stop sample tick of every firing
        # event (LEVEL: the n-th), never before the n-th.
        observed = bench.out_levels(bench.trig_events, pred.end_cycle)
        assert not any(observed[session.arm_cycle + 1:firing_cycle + 1]), \
            f"trig_count {n}: trig_o before the {need}-th event"
        checked = events[need - 1:] if mode == TRIG_PULSE else events[need - 1:need]
        measured, crowded = trig_delays(observed, [stop_ticks[cycle] for cycle, _ in checked])
        for cycle, chs in checked:
            tick = stop_ticks[cycle]
            if tick in crowded:
                crowded_checks.append((tick, n))
                continue
            assert measured[tick] is not None, \
                f"trig_count {n}: trig_o did not rise after the stop sample tick {tick}"
            alone += 1
            for c in chs:
                delays.setdefault(measured[tick], set()).add((c, n))
        # The trigger flag marks exactly the frames of firing events.
        firing_set = {(cyc, c) for cyc, chs in events[need - 1:] for c in chs}
        for c, frames in enumerate(pred.frames):
            for frame in frames:
                if frame.strobe_cycle > session.arm_cycle and frame.done_cycle <= last:
                    assert frame.trigger == int((frame.strobe_cycle, c) in firing_set), (
                        f"ch{c} frame at strobe {frame.strobe_cycle}: trigger {frame.trigger}")
        records = bench.check_session(session, glb)
        bench.check_axi()
        flagged = [Record.unpack(r) for r in records if Record.unpack(r).trigger]
        assert flagged, "no flagged record in memory"
        # The trigger record is the first flagged record stored; with two stop
        # bits on some channels it may come from a later firing event than the
        # n-th, never from an earlier event.
        first = Record.unpack(records[bench.trigger_index(records)])
        frame = next(f for f in pred.frames[first.channel]
                     if (f.ts - 2) % (1 << 40) == first.ts and f.strobe_cycle > session.arm_cycle)
        assert (frame.strobe_cycle, first.channel) in firing_set, \
            f"the trigger record (ch{first.channel}, strobe {frame.strobe_cycle}) is no firing event's"
        dut._log.info("trig_count %d (%s): %d events, firing from cycle %d on ch %s, "
                      "%d flagged records of %d", n, "PULSE" if mode else "LEVEL", len(events),
                      firing_cycle, sorted(firing_chs), len(flagged), len(records))
        if n == 300:
            bench.cover("cp_trig_nth")
    assert len(delays) == 1, f"trigger delay differs between channels or counts: {delays}"
    delay = next(iter(delays))
    # Events too close to an earlier one to be measured alone: trig_o is high
    # that same delay after their tick (the last case's trace holds every cycle).
    for tick, n in crowded_checks:
        assert observed[tick + delay], f"trig_count {n}: trig_o low {delay} after {tick}"
    dut._log.info("T1 latency: %d clocks after the first stop sample tick at OVERSAMPLE %d "
                  "(trig_count %s, channels %s, %d events measured alone, %d next to another)",
                  delay, OVERSAMPLE, sorted({n for _, n in delays[delay]}),
                  sorted({c for c, _ in delays[delay]}), alone, len(crowded_checks))
    assert delay == TRIG_DELAY_AFTER_STOP_TICK, \
        f"T1: {delay} clocks, the spec states {TRIG_DELAY_AFTER_STOP_TICK} at {OVERSAMPLE}x"
    assert {c for c, _ in delays[delay]} == set(range(4)), "not every channel fired"
    bench.cover("cp_trig_latency")
