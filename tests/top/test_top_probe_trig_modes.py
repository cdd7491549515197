"""trig_o in LEVEL and PULSE mode at top level (spec 5.3) across several
pattern, parity and break triggers, triggers while disarmed, a mode change
applied while armed (taken only at the next arm), disarm and re-arm; against
the controller model and, independently, trig_model.trig_out.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model import trig_model
from model.ot_types import CAP_PRETRIG, CAP_TRIGGERED, PAR_EVEN, PAR_NONE, TRIG_LEVEL, TRIG_PULSE
from probe_bench import GlbCfg, ProbeBench, TxFormat, channel_cfg
from probe_capture import good_frames

PAT0, PAT3 = 0x5C, 0x71
# Channels 0 and 3 share a format and every adoption cycle, so their tick
# generators run in lockstep: frames sent a few ns apart give hits in the
# same cycle or in consecutive cycles (ticks at 2 Mbaud x 16 come 1 or 2
# clocks apart).
FORMATS = [TxFormat(2_000_000, 8, PAR_NONE, 0), TxFormat(1_000_000, 8, PAR_EVEN, 0),
           TxFormat(2_000_000, 7, PAR_NONE, 1), TxFormat(2_000_000, 8, PAR_NONE, 0)]


def glb_for(mode, base):
    return GlbCfg(ring_base=base, ring_size=8 * 512, pre_depth=4, trig_mode=mode,
                  flush_timeout=0)


@cocotb.test()
async def test_trig_modes(dut):
    """Cover points: cp_trig_latency."""
    bench = ProbeBench(dut, "probe-trig-modes")
    rng = bench.rng
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    bench.random_stalls(0.2, 0.2, 0.2)
    chans = [channel_cfg(FORMATS[c]) for c in range(4)]
    chans[0].pat_len, chans[0].pat_byte, chans[0].pat_mask = 1, [PAT0, 0, 0, 0], [0x1FF, 0, 0, 0]
    chans[1].trig_parity_en = 1
    chans[2].trig_break_en = 1
    chans[3].pat_len, chans[3].pat_byte, chans[3].pat_mask = 1, [PAT3, 0, 0, 0], [0x0FF, 0, 0, 0]

    def filler(c, count):
        return good_frames(rng, bench.fmt[c], count, PAT0 if c == 0 else PAT3)

    trigger_frames = {0: (PAT0, "ok"), 1: (0x33, "parity"), 2: (0, "break"), 3: (PAT3, "ok")}

    async def triggers(count, max_gap_ns=30_000):
        """count trigger frames on random channels, sometimes two at once."""
        for _ in range(count):
            chosen = rng.sample(range(4), rng.choice([1, 1, 2, 3]))
            tasks = [cocotb.start_soon(bench.send(c, filler(c, rng.randint(0, 2))
                                                  + [trigger_frames[c]]))
                     for c in chosen]
            for task in tasks:
                await task
            await Timer(rng.randrange(1_000, max_gap_ns), unit="ns")

    async def pairs():
        for offset_ns in rng.sample([0, 15, 20, 25, 30, 35, 40, 45, 60] * 2, 12):
            await bench.sources[0].wait()
            await bench.sources[3].wait()
            first = cocotb.start_soon(bench.send(0, [(PAT0, "ok")]))
            if offset_ns:
                await Timer(offset_ns, unit="ns")
            await bench.send(3, [(PAT3, "ok")])
            await first
            await Timer(rng.randrange(2_000, 6_000), unit="ns")

    async def session(mode_at_apply, base, count, apply_mid=None):
        await bench.wait_not_busy()
        await bench.apply(chans, glb_for(mode_at_apply, base))
        await ClockCycles(dut.clk_i, 10)
        await bench.set_arm(1)
        await bench.send(0, filler(0, 3))
        await triggers(count)
        await pairs()
        if apply_mid is not None:
            # A new trig_mode while armed: held until the next arm (spec 2.3).
            await bench.apply(chans, glb_for(apply_mid, base + 0x10_0000))
            await triggers(2)
        await bench.set_arm(0)
        # Triggers while flushing and idle: no trigger event.
        await triggers(2, 8_000)
        await bench.wait_sources()

    await session(TRIG_LEVEL, 0x7000_0000, 4, apply_mid=TRIG_PULSE)
    await session(TRIG_PULSE, 0x7100_0000, 5)   # the pending copy is PULSE already
    await session(TRIG_PULSE, 0x7200_0000, 3)
    await session(TRIG_LEVEL, 0x7300_0000, 3)
    await bench.wait_not_busy()
    await ClockCycles(dut.clk_i, 20)

    pred = bench.predict()
    assert [s.glb.trig_mode for s in pred.sessions] == [TRIG_LEVEL, TRIG_PULSE, TRIG_PULSE,
                                                        TRIG_LEVEL]
    bench.check_trig(pred)
    bench.check_axi()

    # Independent second model over each arm-to-arm stretch.
    observed = bench.levels("trig_o", pred.end_cycle)
    bounds = [s.arm_cycle for s in pred.sessions] + [pred.end_cycle]
    active = [int(out["state"] in (CAP_PRETRIG, CAP_TRIGGERED)) for out in pred.ctrl]
    for index, sess in enumerate(pred.sessions):
        first, last = bounds[index], bounds[index + 1]
        expected = trig_model.trig_out(pred.hit_mask[first:last], pred.arm[first:last],
                                       sess.glb.trig_mode, active[first:last])
        assert observed[first] == 0, f"cycle {first}: trig_o high at the arm"
        for k in range(1, last - first):
            assert observed[first + k] == expected[k], (
                f"cycle {first + k}: trig_o {observed[first + k]}, trig_out {expected[k]}"
                f" (session {index}, mode {sess.glb.trig_mode})")

    # Every event gives trig_o one clock later; PULSE is one cycle per event;
    # hits while disarmed give nothing.
    events = [n for n, out in enumerate(pred.ctrl) if out["event"]]
    hits = [n for n in range(pred.end_cycle + 1) if pred.hit_mask[n]]
    idle_hits = [n for n in hits if n not in events]
    assert idle_hits, "no hit while disarmed"
    pulses = 0
    consecutive = False
    for sess_index, sess in enumerate(pred.sessions):
        first, last = bounds[sess_index], bounds[sess_index + 1]
        sess_events = [n for n in events if first <= n < last]
        assert len(sess_events) >= 3, f"session {sess_index}: {len(sess_events)} trigger events"
        for n in sess_events:
            assert observed[n + 1] == 1, f"cycle {n}: event, trig_o low in cycle {n + 1}"
        if sess.glb.trig_mode == TRIG_PULSE:
            for n in range(first, last):
                assert observed[n] == int(n - 1 in sess_events), f"cycle {n}: PULSE trig_o"
            pulses += len(sess_events)
            if any(n + 1 in sess_events for n in sess_events):
                consecutive = True
        else:
            rise = sess_events[0] + 1
            fall = next(n for n in range(rise, last) if not observed[n])
            disarm = next(n for n in range(rise, last) if not pred.arm[n])
            assert fall == disarm + 1, f"LEVEL trig_o falls in cycle {fall}, arm_i low in {disarm}"
    multi = [n for n in events if bin(pred.hit_mask[n]).count("1") > 1]
    pair_gaps = sorted({abs(a - b) for a in events for b in events
                        if a != b and abs(a - b) <= 4})
    dut._log.info("events 1..4 cycles apart: %s", pair_gaps)
    assert multi, "no two channels hit in one cycle"
    assert consecutive, "no PULSE events in consecutive cycles"
    dut._log.info("%d events (%d on several channels in one cycle), %d PULSE pulses, %d hits"
                  " while disarmed", len(events), len(multi), pulses, len(idle_hits))
    bench.cover("cp_trig_latency")

    # The records of every session (no drops with this memory).
    for index, sess in enumerate(pred.sessions):
        records, dropped, _ = sess.written(bench.responses(sess.arm_cycle))
        assert dropped == 0
    last = pred.sessions[-1]
    records, _, _ = last.written(bench.responses(last.arm_cycle))
    bench.check_ring(last.glb, records, int(dut.wr_ptr_o.value), int(dut.wrap_o.value),
                     "last session")
