"""Unit test of oa_word_rx against the model (doc/odeon_a429.rst 4.3 to 4.7,
5.1, port list section 12): conditioned-symbol streams whose levels last at
least L cycles (the filter's guarantee), words of 1 to 34 bits with pulses
and NULLs drawn on both sides of every window, band-to-band changes, the
invalid state in GAP, PULSE and RZ, stuck levels, gaps around gap_min and
shorter than null_max; settings drawn at random (small windows, so words
are short) and changed at idle points with change_i; every trigger enable;
the packer's ready within 2 N_CH cycles; arm_start pulses (words across
the arm window), capture and fire at random; reset in operation. idle_o,
word_o, hit_o, inflight_o, valid_o and the held word wd_o are compared in
every cycle.
"""
BUILD = {
    "toplevel": "tb_oa_word_rx",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/a429/oa_pkg.sv", "rtl/a429/oa_word_rx.sv",
                "tests/a429/a429_cfg_flat.sv", "tests/a429/tb_oa_word_rx.sv"],
    "timeout_s": 900,
}

import cocotb

from a429_unit import UnitBench, word_rx_idle
from model.a429_model import (BAD, FILT_LEN, NULL, ONE, ZERO, ChCfg, HeldWord, WordRx, clamp,
                              GAP, INV, PULSE, RZ, SYNC)

CYCLES = 250_000


def random_cfg(rng):
    null_max = rng.randint(FILT_LEN, 140)
    return clamp(ChCfg(enable=int(rng.random() < 0.95), speed=rng.randrange(2),
                       bit_min=rng.randint(55, 80), bit_max=rng.randint(90, 140),
                       pulse_min=rng.randint(26, 40), pulse_max=rng.randint(45, 70),
                       null_max=null_max, gap_min=rng.randint(120, 260),
                       lbl_filt=rng.randrange(2), sdi_filt=rng.randrange(2),
                       sdi_pass=rng.randrange(16), labels=rng.getrandbits(256),
                       trig_en=rng.randrange(64)))


def symbol_stream(rng):
    """(symbol, cycles) levels, each at least L cycles."""
    def lvl(lo, hi):
        return rng.randint(max(lo, FILT_LEN), max(hi, FILT_LEN))
    while True:
        n_bits = rng.choice([32, 32, 32, rng.randint(1, 34)])
        for k in range(n_bits):
            band = rng.choice([ONE, ZERO])
            roll = rng.random()
            if roll < 0.01:
                yield BAD, lvl(25, 200)
            elif roll < 0.02:
                yield band, lvl(25, 40)
                yield (ZERO if band == ONE else ONE), lvl(25, 60)
            elif roll < 0.025:
                yield band, lvl(150, 400)             # stuck band
            else:
                yield band, lvl(24, 75)
            roll = rng.random()
            if k == n_bits - 1:
                break
            if roll < 0.01:
                yield NULL, lvl(150, 300)             # cut short
            elif roll < 0.02:
                yield BAD, lvl(25, 80)
                yield NULL, lvl(25, 40)
            else:
                yield NULL, lvl(20, 90)
        roll = rng.random()
        if roll < 0.03:
            yield NULL, lvl(25, 60)
            yield BAD, lvl(25, 300)
        yield NULL, lvl(60, 420)


@cocotb.test()
async def random_streams(dut):
    bench = UnitBench(dut, "word_rx_random")
    rng = bench.rng
    model = WordRx()

    drive_idle = word_rx_idle(dut)
    await bench.start(drive_idle)
    cfg = random_cfg(rng)
    cfg.enable = 1
    dut.cfg_i.value = cfg.flat()
    # the harness's cfg_i is the active copy: a change needs change_i at an idle point
    model_cfg = clamp(ChCfg())
    pending_change = True
    stream = symbol_stream(rng)
    sym, left = NULL, 0
    ts = 0
    capture = fire = 0
    ready_delay = None
    seen = set()
    resets = 0
    for n in range(CYCLES):
        if left == 0:
            sym, left = next(stream)
        left -= 1
        arm_start = int(rng.random() < 1 / 4000)
        if rng.random() < 1 / 3000:
            capture = rng.randrange(2)
        if rng.random() < 1 / 3000:
            fire = rng.randrange(2)
        if rng.random() < 1 / 5000:
            cfg = random_cfg(rng)
            pending_change = True
        idle, edges = model.front(sym, model_cfg)
        change = int(pending_change and bool(idle))
        if not model.valid:
            ready_delay = None
        else:
            ready_delay = rng.randint(0, 7) if ready_delay is None else ready_delay - 1
        ready = int(model.valid and ready_delay is not None and ready_delay <= 0)
        if ready:
            ready_delay = None
        pat_hit = int(rng.random() < 0.3)
        dut.sym_i.value = sym
        dut.cfg_i.value = model_cfg.flat()
        dut.change_i.value = change
        dut.pat_hit_i.value = pat_hit
        dut.ts_i.value = ts
        dut.arm_start_i.value = arm_start
        dut.capture_i.value = capture
        dut.fire_i.value = fire
        dut.ready_i.value = ready
        await bench.cycle_end()
        got = {"idle": int(dut.idle_o.value), "word": int(dut.word_o.value),
               "hit": int(dut.hit_o.value), "inflight": int(dut.inflight_o.value),
               "valid": int(dut.valid_o.value), "wd": HeldWord.unpack(int(dut.wd_o.value))}
        state = model.state
        out = model.back(sym, model_cfg, edges, pat_hit, ts, arm_start, capture, fire, ready)
        want = {"idle": idle, "word": out["word"], "hit": out["hit"],
                "inflight": out["inflight"], "valid": out["valid"], "wd": out["wd"]}
        for key in want:
            assert got[key] == want[key], \
                (f"cycle {n}: {key} {got[key]}, model {want[key]} (state {state}, sym {sym}, "
                 f"k {out['k']})")
        assert not out.get("overrun"), f"cycle {n}: stimulus let a held word be overwritten"
        if out["end"]:
            wd = out.get("new_wd")
            seen.add(("end", state))
            if wd is not None:
                for flag in ("par_err", "gap_err", "win_err", "cut", "over", "inv", "hit"):
                    if getattr(wd, flag):
                        seen.add(flag)
        if out["stale_now"] and out["end"]:
            seen.add("stale")
        if change:
            model_cfg = cfg.copy()
            pending_change = False
        ts = 0 if arm_start else (ts + 1) & ((1 << 40) - 1)
        await bench.next_cycle()
        if n in (CYCLES // 3, 2 * CYCLES // 3):
            await bench.reset(drive_idle)
            model.reset()
            model_cfg = clamp(ChCfg())
            pending_change = True
            ts = 0
            resets += 1
    dut._log.info("seen: %s", sorted(map(str, seen)))
    for item in ("par_err", "gap_err", "win_err", "cut", "over", "inv", "hit", "stale"):
        assert item in seen, f"stimulus never produced {item}"
    for item in (PULSE, RZ, INV):
        assert ("end", item) in seen, f"no word ended in state {item}"
    bench.cover("cp_cut_each_count")
    bench.cover("cp_inv_each_state")
    bench.cover("cp_one_hit_per_word")


async def drive_levels(bench, model, cfg, levels, ends):
    """Drive (symbol, cycles) levels with cfg active, the packer ready at
    once, no arm; compare every output; append each kept held word to ends."""
    dut = bench.dut
    ts = 0
    for sym, cycles in levels:
        for _ in range(cycles):
            idle, edges = model.front(sym, cfg)
            ready = model.valid
            dut.sym_i.value = sym
            dut.cfg_i.value = cfg.flat()
            dut.change_i.value = 0
            dut.pat_hit_i.value = 0
            dut.ts_i.value = ts
            dut.arm_start_i.value = 0
            dut.capture_i.value = 1
            dut.fire_i.value = 1
            dut.ready_i.value = ready
            await bench.cycle_end()
            got = (int(dut.idle_o.value), int(dut.word_o.value), int(dut.hit_o.value),
                   int(dut.valid_o.value), HeldWord.unpack(int(dut.wd_o.value)))
            out = model.back(sym, cfg, edges, 0, ts, 0, 1, 1, ready)
            want = (idle, out["word"], out["hit"], out["valid"], out["wd"])
            assert got == want, f"cycle {bench.cycle}: {got[:4]} model {want[:4]}"
            if out.get("new_wd") is not None:
                ends.append(out["new_wd"])
            ts += 1
            await bench.next_cycle()


@cocotb.test()
async def windows_and_timers(dut):
    """Pulse and bit times at min - 1, min, max, max + 1 of their windows
    (win_err exactly outside), the first word after SYNC with no gap check,
    the timers saturating at 65,535 in a long NULL."""
    bench = UnitBench(dut, "word_rx_windows")
    model = WordRx()

    drive_idle = word_rx_idle(dut)
    await bench.start(drive_idle)
    cfg = clamp(ChCfg(enable=1, bit_min=80, bit_max=120, pulse_min=40, pulse_max=60,
                      null_max=150, gap_min=400, trig_en=0x3F))
    # reset active copy is disabled; this harness drives the active copy directly
    model_cfg = cfg
    ends = []

    def word(pulse=50, bit=100, k_pulse=None, k_bit=None):
        levels = []
        for k in range(32):
            p = pulse if k == k_pulse else 50
            b = bit if k == k_bit else 100
            levels.append((ONE if k % 3 else ZERO, p))
            if k < 31:
                levels.append((NULL, b - p))
        return levels
    levels = [(NULL, 400)]                       # SYNC: null_max of NULL
    levels += word() + [(NULL, 300)]              # first word after SYNC: gap short, not checked
    cases = [("pulse", 39, 1), ("pulse", 40, 0), ("pulse", 60, 0), ("pulse", 61, 1),
             ("bit", 79, 1), ("bit", 80, 0), ("bit", 120, 0), ("bit", 121, 1)]
    for kind, value, _ in cases:
        if kind == "pulse":
            levels += word(pulse=value, k_pulse=7)
        else:
            levels += word(bit=value, k_bit=9)
        levels += [(NULL, 600)]
    levels += [(NULL, 70_000)] + word() + [(NULL, 600)]   # timers saturate
    await drive_levels(bench, model, model_cfg, levels, ends)
    assert len(ends) == 2 + len(cases), f"{len(ends)} words"
    assert not ends[0].gap_err, "gap checked on the first word after SYNC"
    for wd, (kind, value, flagged) in zip(ends[1:], cases):
        assert wd.win_err == flagged, f"{kind} {value}: win_err {wd.win_err}"
        assert wd.count == 32
    assert not ends[-1].gap_err and model.bt >= 600
    for name in ("cp_bit_window", "cp_pulse_window", "cp_gap_first_word", "cp_timer_saturate"):
        bench.cover(name)
