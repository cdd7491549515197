"""Decoding and triggers through odeon_spi: every mode x widths 4, 8, 13,
16 x MSB/LSB first x chip-select polarity, transfers longer than the width,
partial words at release, stray clock edges, chip-select glitches, the line
filter, record line selection and cocotbext-spi's SpiMaster; masked word
sequences of 1 to 4 words on MOSI, on MISO and on both, overlaps, a
sequence split by a release, mask bits above the width, the n-th word and
partial-word triggers and the trigger latency (S2) from the sampling edge
of the last bit on the synchronized clock. Memory, trig_o and stray_cnt_o
against the model, the words against what was sent and against sigrok-cli,
the model's hits against a direct scan of the words sent.
"""
BUILD = {
    "toplevel": "tb_odeon_spi",
    "sources": ["rtl/spi/odeon_spi.f", "tests/spi/spi_cfg_flat.sv", "tests/spi/tb_odeon_spi.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from spi_bench import (TRIG_PULSE, BusCfg, GlbCfg, SpiBench, SpiRecord, mode0_transfer,
                       sample_cycle, split_words, word_value)
from model.spi_model import CS, MISO, MOSI, REC_BOTH, REC_MISO, REC_MOSI, REC_TS_MASK, SCLK
from model.spi_unit_model import stale_by_timestamp

RING = GlbCfg(ring_base=0x1000_0000, ring_size=1 << 20, pre_depth=32, flush_timeout=20)


def legal_skew(rng, half_ns, filter_len=0):
    """A clock-to-data skew inside the legal range of spec 8 for this phase."""
    lo = -(half_ns - 20 - 2)
    hi = half_ns - 2
    return rng.randint(lo, hi)


def expected_words(bits_mosi, bits_miso, width, lsb_first):
    """(mosi, miso, bits) per word from what was sent: the ground truth."""
    out = []
    for wm, ws in zip(split_words(bits_mosi, width), split_words(bits_miso, width)):
        out.append((word_value(wm, lsb_first, width), word_value(ws, lsb_first, width), len(wm)))
    return out


def words_of(records, rec_lines=REC_BOTH):
    """(mosi, miso, bits, flags) per word from memory records (one or two per
    word; with BOTH the MOSI record carries item_cont, spec 6.1)."""
    recs = [SpiRecord.unpack(r) for r in records]
    out = []
    step = 2 if rec_lines == REC_BOTH else 1
    for i in range(0, len(recs), step):
        group = recs[i:i + step]
        assert [r.item_cont for r in group] == [1] * (step - 1) + [0], \
            f"word {i // step}: item_cont {[r.item_cont for r in group]} in memory"
        mosi = next((r.data for r in group if r.line == 0), None)
        miso = next((r.data for r in group if r.line == 1), None)
        out.append((mosi, miso, group[0].count + 1, group[0]))
    return out


async def setup(bench, bus, glb=RING):
    await bench.start()
    bench.clear_memory(glb.ring_base, 1 << 16)
    await bench.apply(bus, glb)
    await ClockCycles(bench.dut.clk_i, 4)
    await bench.set_arm(1)
    await ClockCycles(bench.dut.clk_i, 6)


async def move_idle(bench, mode, cs_pol):
    """Lines to the idle levels of a setting (may make one stray edge)."""
    wave = bench.wave(20)
    wave.set(wave.t, CS, 1 - cs_pol)
    wave.set(wave.t + 40, SCLK, (mode >> 1) & 1)
    wave.idle(120)
    await bench.play(wave)


def finish_checks(bench, pred, glb=RING):
    assert len(pred.sessions) == 1
    session = pred.sessions[0]
    records = bench.check_session(session, glb)
    bench.check_trig(pred)
    bench.check_stray(pred)
    bench.check_axi()
    return session, records


@cocotb.test()
async def test_modes_widths(dut):
    """64 settings (mode, width 4/8/13/16, MSB/LSB, CS polarity), each with a
    transfer of 2.5 words and one of one word at a random legal phase and
    skew; the words in memory equal what was sent, the model and sigrok-cli.
    Cover points: cp_mode_0_3, cp_width_4_16 (those widths), cp_msb_lsb,
    cp_cs_pol, cp_long_transfer, cp_partial_word, cp_ts_first_edge,
    cp_sigrok_match."""
    bench = SpiBench(dut, "spi-modes-widths")
    rng = bench.rng
    # trigger on the first word of the first setting, so every record goes to memory
    first = BusCfg(enable=1, trig_word_n=1)
    await setup(bench, first)
    segments = []
    for mode in range(4):
        for width in (4, 8, 13, 16):
            for lsb in (0, 1):
                for cs_pol in (0, 1):
                    bus = BusCfg(enable=1, mode=mode, width=width, lsb_first=lsb, cs_pol=cs_pol,
                                 trig_word_n=1 if not segments else 0)
                    await bench.apply(bus, RING)
                    await ClockCycles(dut.clk_i, 3)
                    await move_idle(bench, mode, cs_pol)
                    half = rng.choice([40, 60, 100])
                    wave = bench.wave(30)
                    sent = []
                    for nbits in (width * 2 + width // 2, width):
                        wave.idle(rng.randrange(20))
                        bm = [rng.randrange(2) for _ in range(nbits)]
                        bs = [rng.randrange(2) for _ in range(nbits)]
                        wave.transfer(mode, cs_pol, bm, bs, half, legal_skew(rng, half),
                                      legal_skew(rng, half), gap=half + 60)
                        sent += expected_words(bm, bs, width, lsb)
                    t0 = bench.now_ns()
                    await bench.play(wave)
                    await Timer(200, unit="ns")
                    segments.append((mode, width, lsb, cs_pol, sent, int(t0 * 1000),
                                     int(bench.now_ns() * 1000)))
    await ClockCycles(dut.clk_i, 50)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session, records = finish_checks(bench, pred)
    # The words against what was sent (independent of the model).
    got = words_of(records)
    want = [w for seg in segments for w in seg[4]]
    assert len(got) == len(want), f"{len(got)} words in memory, {len(want)} sent"
    for i, ((gm, gs, gbits, rec), (wm, ws, wbits)) in enumerate(zip(got, want)):
        assert (gm, gs, gbits) == (wm, ws, wbits), \
            f"word {i}: memory {gm:#x}/{gs:#x} ({gbits} bits), sent {wm:#x}/{ws:#x} ({wbits} bits)"
        assert rec.partial == int(wbits < segments_width(segments, i)), f"word {i}: partial flag"
    # sigrok-cli, each setting on its own stretch of the dump.
    settings = [(mode, width, lsb, cs_pol, t_from, t_to)
                for mode, width, lsb, cs_pol, _, t_from, t_to in segments]
    total = bench.sigrok_check(records, settings, ts_to_ns(bench, session.arm_cycle))
    assert total == len(want) - count_partials(segments), f"sigrok matched {total} full words"
    for name in ("cp_mode_0_3", "cp_msb_lsb", "cp_cs_pol", "cp_long_transfer",
                 "cp_partial_word", "cp_sigrok_match"):
        bench.cover(name)


def segments_width(segments, index):
    for seg in segments:
        if index < len(seg[4]):
            return seg[1]
        index -= len(seg[4])
    raise IndexError(index)


def count_partials(segments):
    return sum(1 for seg in segments for w in seg[4] if w[2] < seg[1])


def ts_to_ns(bench, arm_cycle):
    """Raw time (ns) between the clock edges around which a record's first
    sampling edge was sampled: ts names cycle ts + arm + 1, whose closing edge
    first saw the new SCLK level."""
    def conv(ts):
        cycle = ts + arm_cycle + 1
        return (bench.edge_ps(cycle + 1) - 10_000) / 1000
    return conv


async def transfers(bench, mode, cs_pol, nbits_list, half=60, gap=120, **kw):
    rng = bench.rng
    wave = bench.wave(30)
    for nbits in nbits_list:
        wave.idle(rng.randrange(20))
        wave.transfer(mode, cs_pol, [rng.randrange(2) for _ in range(nbits)],
                      [rng.randrange(2) for _ in range(nbits)], half, legal_skew(rng, half),
                      legal_skew(rng, half), gap=gap, **kw)
    await bench.play(wave)


@cocotb.test()
async def test_bad_input(dut):
    """Partial words of every length, a release right after a full word, SCLK
    edges in the assertion and release cycles, stray edges before
    transfers, chip-select glitches, SCLK and data glitches with and without
    the filter, record line selection, clamped widths, CS active at enable,
    a polarity change on a steady line, applies during a transfer (changed
    and unchanged); memory, trig_o and stray_cnt_o against the model.
    Cover points: cp_partial_word, cp_release_no_bits, cp_edge_in_start_cycle,
    cp_edge_in_release_cycle, cp_stray_count, cp_stray_flag, cp_cs_glitch,
    cp_sclk_glitch_filtered, cp_filter_off, cp_rec_lines, cp_width_4_16
    (clamp), cp_cs_active_at_enable, cp_cs_pol_change_steady,
    cp_cfg_apply_in_transfer, cp_cfg_apply_same, cp_words_two_cycles_apart,
    cp_filter_len_change; a disabled decoder; applies in consecutive cycles."""
    bench = SpiBench(dut, "spi-bad-input")
    rng = bench.rng
    await setup(bench, BusCfg(enable=1, width=7, trig_word_n=1))
    # partial words of 1..W-1 bits after a full word; a release right after two words
    await transfers(bench, 0, 0, [7 + k for k in range(1, 7)] + [14])
    # SCLK edge in the CS assertion cycle and in the release cycle
    await transfers(bench, 0, 0, [9, 9, 7], setup=4, hold=5)
    # stray edges (both directions) before transfers; the flag on the next first word only
    for count in (1, 2, 5):
        wave = bench.wave(20)
        wave.stray(count)
        await bench.play(wave)
        await transfers(bench, 0, 0, [14])
    # chip-select glitches: one long enough to be seen, one shorter than a clock
    await transfers(bench, 0, 0, [21], cs_glitch=(9, 30))
    await transfers(bench, 0, 0, [21], cs_glitch=(12, 7))
    await transfers(bench, 0, 0, [21], cs_glitch=(3, 45))
    # SCLK and MOSI glitches, filter off: an extra bit or a wrong one
    task = cocotb.start_soon(transfers(bench, 0, 0, [28], half=100))
    await bench.glitch(SCLK, 900, 30)
    await bench.glitch(MOSI, 1400, 30)
    await task
    # filter 2 at a slower clock: a one-sample glitch on every line is removed
    bus = BusCfg(enable=1, width=7, filter_len=2)
    await bench.apply(bus, RING)
    await ClockCycles(dut.clk_i, 4)
    task = cocotb.start_soon(transfers(bench, 0, 0, [28], half=100))
    for line in (SCLK, MOSI, MISO, CS):
        await bench.glitch(line, 300, 15)
    await task
    bench.cover("cp_sclk_glitch_filtered")
    # record lines: MOSI only, MISO only, code 3 (BOTH); clamped widths 2 and
    # 20; the second word of each transfer fires (trigger bit in its first record)
    for rec_lines, width in ((REC_MOSI, 5), (REC_MISO, 2), (3, 20), (REC_BOTH, 31)):
        await bench.apply(BusCfg(enable=1, width=width, rec_lines=rec_lines, mode=1,
                                 trig_word_n=2), RING)
        await ClockCycles(dut.clk_i, 4)
        await move_idle(bench, 1, 0)
        await transfers(bench, 1, 0, [16 + 3, 4])
    bench.cover("cp_rec_lines")
    # disabled: traffic gives no words, records, triggers or stray counts
    await bench.apply(BusCfg(enable=0, width=8, trig_word_n=1), RING)
    await ClockCycles(dut.clk_i, 4)
    await move_idle(bench, 0, 0)
    await transfers(bench, 0, 0, [8, 17])
    wave = bench.wave(20)
    wave.stray(3)
    await bench.play(wave)
    # filter length changed while line changes are inside the filter, by
    # applies in consecutive cycles (one of them in the adoption cycle)
    await bench.apply(BusCfg(enable=1, width=8, filter_len=5), RING)
    await ClockCycles(dut.clk_i, 4)
    task = cocotb.start_soon(transfers(bench, 0, 0, [16], half=140))
    await Timer(1500, unit="ns")
    configs = [(BusCfg(enable=1, width=8, filter_len=(9, 1, 3, 6)[i % 4]), RING)
               for i in range(rng.randint(30, 40))]
    await bench.apply_burst(configs)
    await task
    wave = bench.wave(20)
    for i in range(12):
        wave.set(wave.t + 25 * i, MOSI, i & 1)
        wave.set(wave.t + 25 * i + 10, SCLK, i & 1)
    wave.idle(400)
    apply_task = cocotb.start_soon(bench.apply_burst(
        [(BusCfg(enable=1, width=8, filter_len=(2, 7, 0, 4)[i % 4]), RING) for i in range(9)]))
    await bench.play(wave)
    await apply_task
    await transfers(bench, 0, 0, [8], half=200)
    await bench.apply(BusCfg(enable=1, width=8), RING)
    await ClockCycles(dut.clk_i, 4)
    bench.cover("cp_filter_len_change")
    # CS active when enabled, and a polarity change on a steady line
    await bench.apply(BusCfg(enable=0, width=8), RING)
    await ClockCycles(dut.clk_i, 4)
    wave = bench.wave(20)
    wave.set(wave.t, CS, 0)
    wave.idle(100)
    await bench.play(wave)
    await bench.apply(BusCfg(enable=1, width=8), RING)
    await ClockCycles(dut.clk_i, 6)
    wave = bench.wave(20)
    wave.stray(4)       # clock while CS is active but no transfer has started
    wave.set(wave.t, CS, 1)
    wave.idle(200)
    await bench.play(wave)
    await transfers(bench, 0, 0, [8])
    wave = bench.wave(20)
    wave.set(wave.t, CS, 1)
    await bench.play(wave)
    await bench.apply(BusCfg(enable=1, width=8, cs_pol=1), RING)   # CS steady high: active now
    await ClockCycles(dut.clk_i, 8)
    await transfers(bench, 0, 1, [8])  # asserts from high: first a release is needed
    await move_idle(bench, 0, 1)
    await transfers(bench, 0, 1, [8, 8])
    # applies during a transfer: a changed one waits for the release, an unchanged one adopts
    same = BusCfg(enable=1, width=8, cs_pol=1)
    task = cocotb.start_soon(transfers(bench, 0, 1, [24], half=100))
    await Timer(1000, unit="ns")
    await bench.apply(same, RING)
    await Timer(800, unit="ns")
    await bench.apply(BusCfg(enable=1, width=6, cs_pol=1), RING)
    await task
    await transfers(bench, 0, 1, [12])
    # partial words two cycles apart: CS asserted with a rising SCLK edge in
    # one clock and released with the falling edge in the next, six times
    await bench.apply(BusCfg(enable=1, width=4), RING)
    await ClockCycles(dut.clk_i, 4)
    await move_idle(bench, 0, 0)
    wave = bench.wave(40)
    t = wave.t + (wave.edge_phase + 5 - wave.t) % 20
    for i in range(6):
        wave.set(t + 40 * i, CS, 0)
        wave.set(t + 40 * i, SCLK, 1)
        wave.set(t + 40 * i, MOSI, i & 1)
        wave.set(t + 40 * i + 20, CS, 1)
        wave.set(t + 40 * i + 20, SCLK, 0)
    wave.t = t + 400
    await bench.play(wave)
    await ClockCycles(dut.clk_i, 50)
    await bench.disarm_and_drain()
    pred = bench.predict()
    finish_checks(bench, pred)
    words = [w for w in pred.words if w.valid]
    assert any(w.partial for w in words) and any(w.stray for w in words)
    assert any(w.count + 1 == 1 and w.partial for w in words)
    gaps = [b.cycle - a.cycle for a, b in zip(words, words[1:])]
    assert min(gaps) == 2, f"closest words {min(gaps)} cycles apart"
    bench.log.info("words: %d, partial %d, with stray %d, closest two %d cycles apart",
                   len(words), sum(w.partial for w in words), sum(w.stray for w in words),
                   min(gaps))
    for name in ("cp_release_no_bits", "cp_edge_in_start_cycle", "cp_edge_in_release_cycle",
                 "cp_stray_count", "cp_stray_flag", "cp_cs_glitch", "cp_filter_off",
                 "cp_cs_active_at_enable", "cp_cs_pol_change_steady",
                 "cp_cfg_apply_in_transfer", "cp_cfg_apply_same"):
        bench.cover(name)


@cocotb.test()
async def test_spimaster(dut):
    """cocotbext-spi's SpiMaster drives bursts of three words (one transfer,
    CS held) and single words in every mode, widths 8 and 12, MSB and LSB
    first, both CS polarities; the bench drives MISO. MOSI words in memory
    equal the words written; memory equals the model; sigrok-cli agrees.
    Cover points: cp_long_transfer, cp_sigrok_match."""
    bench = SpiBench(dut, "spi-master", record_lines=True)
    rng = bench.rng
    await setup(bench, BusCfg(enable=1, trig_word_n=1))
    written, settings = [], []
    for mode in range(4):
        for width, lsb, cs_pol in ((8, 0, 0), (12, 1, 1)):
            await bench.apply(BusCfg(enable=1, mode=mode, width=width, lsb_first=lsb,
                                     cs_pol=cs_pol, trig_word_n=int(not settings)), RING)
            await ClockCycles(dut.clk_i, 4)
            await move_idle(bench, mode, cs_pol)
            await Timer(3, unit="ns")
            t_from = int(bench.now_ns() * 1000)
            master = bench.spi_master(mode, width, lsb, cs_pol, 5e6)
            words = [rng.randrange(1 << width) for _ in range(4)]
            dut.spi_miso.value = rng.randrange(2)
            await master.write(words[:3], burst=True)
            await Timer(300, unit="ns")
            await master.write(words[3:])
            await Timer(500, unit="ns")
            master._run_coroutine_obj.cancel()
            written += words
            settings.append((mode, width, lsb, cs_pol, t_from, int(bench.now_ns() * 1000)))
    await ClockCycles(dut.clk_i, 50)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session, records = finish_checks(bench, pred)
    mosi = [SpiRecord.unpack(r).data for r in records if SpiRecord.unpack(r).line == 0]
    assert mosi == written, \
        f"MOSI words {[hex(v) for v in mosi]}, written {[hex(v) for v in written]}"
    total = bench.sigrok_check(records, settings, ts_to_ns(bench, session.arm_cycle))
    assert total == len(written)
    bench.cover("cp_sigrok_match")


@cocotb.test()
async def test_stray_saturation(dut):
    """65,540 SCLK edges while CS is inactive: stray_cnt_o counts them and
    stops at 65,535; the next arm clears it (spec 4.5, read directly).
    Cover point: cp_stray_count (saturation)."""
    bench = SpiBench(dut, "spi-stray-saturation")
    await setup(bench, BusCfg(enable=1))
    wave = bench.wave(20)
    wave.stray(1000, half_ns=30)
    await bench.play(wave)
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.stray_cnt_o.value) == 1000, f"stray_cnt_o {int(dut.stray_cnt_o.value)}"
    wave = bench.wave(20)
    wave.stray(65540 - 1000, half_ns=30)
    await bench.play(wave)
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.stray_cnt_o.value) == 65535, f"stray_cnt_o {int(dut.stray_cnt_o.value)}"
    await bench.set_arm(0)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.stray_cnt_o.value) == 0, "stray_cnt_o not cleared by the arm"
    bench.cover("cp_stray_count")


@cocotb.test()
async def test_cs_tied_active(dut):
    """cs_ni held at its active level from reset on (a bus without chip
    select, spec 1.4): the decoder, enabled after reset, never sees an
    assertion edge (spec 4.2), so 200 clocked bits give no word, no record
    and no trigger; their 400 clock edges are outside any transfer, so all
    are stray edges (spec 4.5), counted in stray_cnt_o since the arm. Then
    a new arm, chip select released (no clock edge) and a transfer of two
    words: the arm cleared the count and the pending flag (spec 4.5), so no
    record carries the flag; then four stray edges and another transfer of
    two words: the flag on its first word's records only, the count 4.
    Memory, trig_o and stray_cnt_o against the model."""
    bench = SpiBench(dut, "spi-cs-tied")
    await bench.start(cs_idle=0)
    bench.clear_memory(RING.ring_base, 1 << 12)
    bus = BusCfg(enable=1, trig_word_n=1, trig_partial_en=1)
    await bench.apply(bus, RING)
    await ClockCycles(dut.clk_i, 4)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 4)
    wave = bench.wave(20)
    for i in range(200):
        wave.set(wave.t + 80 * i, MOSI, bench.rng.randrange(2))
        wave.set(wave.t + 80 * i + 40, SCLK, 1)
        wave.set(wave.t + 80 * i + 80, SCLK, 0)
    wave.t += 80 * 200 + 100
    await bench.play(wave)
    await bench.disarm_and_drain()
    pred = bench.predict()
    assert not pred.words, f"the model decoded {len(pred.words)} words"
    finish_checks(bench, pred)
    assert int(dut.wr_ptr_o.value) == RING.ring_base
    assert int(dut.stray_cnt_o.value) == 400, \
        f"stray_cnt_o {int(dut.stray_cnt_o.value)} after 400 edges with no transfer"
    # chip select released with the clock at its idle level, a new capture
    ring2 = GlbCfg(ring_base=0x1100_0000, ring_size=1 << 20, pre_depth=32, flush_timeout=20)
    bench.clear_memory(ring2.ring_base, 1 << 12)
    await bench.apply(bus, ring2)
    await ClockCycles(dut.clk_i, 4)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 4)
    wave = bench.wave(20)
    wave.set(wave.t, CS, 1)
    wave.idle(200)
    bm = [bench.rng.randrange(2) for _ in range(16)]
    bs = [bench.rng.randrange(2) for _ in range(16)]
    wave.transfer(0, 0, bm, bs, 60, 5, -5, gap=200)
    await bench.play(wave)
    await ClockCycles(dut.clk_i, 20)
    assert int(dut.stray_cnt_o.value) == 0, "stray_cnt_o not restarted by the arm"
    wave = bench.wave(20)
    wave.stray(4)
    bm2 = [bench.rng.randrange(2) for _ in range(16)]
    bs2 = [bench.rng.randrange(2) for _ in range(16)]
    wave.transfer(0, 0, bm2, bs2, 60, -5, 5, gap=200)
    await bench.play(wave)
    await ClockCycles(dut.clk_i, 20)
    await bench.disarm_and_drain()
    pred = bench.predict()
    assert len(pred.sessions) == 2
    records = bench.check_session(pred.sessions[1], ring2)
    bench.check_trig(pred)
    bench.check_stray(pred)
    bench.check_axi()
    got = [(m, s, bits, rec.stray, rec.sof) for m, s, bits, rec in words_of(records)]
    want = [(m, s, bits, 0, int(i == 0))
            for i, (m, s, bits) in enumerate(expected_words(bm, bs, 8, 0))]
    want += [(m, s, bits, int(i == 0), int(i == 0))
             for i, (m, s, bits) in enumerate(expected_words(bm2, bs2, 8, 0))]
    assert got == want, f"words in memory {got}, sent (with the stray flag) {want}"
    assert [SpiRecord.unpack(r).stray for r in records] == [0, 0, 0, 0, 1, 1, 0, 0], \
        "the stray flag not on both records of the first word after the strays only"
    assert int(dut.stray_cnt_o.value) == 4, \
        f"stray_cnt_o {int(dut.stray_cnt_o.value)} after four stray edges since the arm"


async def stray_arm_case(bench, index, offsets, filter_len):
    """One capture: SCLK edges with chip select inactive that reach the
    conditioned clock in cycles a + offset (offsets in order, an even number
    of them so the clock ends at its idle level), the arm taking effect in
    cycle a, then a transfer of two words. Returns the first word's records,
    stray_cnt_o at the end and the number of edges after the arm cycle."""
    dut, rng = bench.dut, bench.rng
    glb = GlbCfg(ring_base=0x1200_0000 + 0x10000 * index, ring_size=1 << 16, pre_depth=32,
                 flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 12)
    await bench.apply(BusCfg(enable=1, width=8, filter_len=filter_len, trig_word_n=1), glb)
    await ClockCycles(dut.clk_i, 40)
    a = bench.cycle_now() + 40
    wave = bench.wave(0)
    level = 0
    for offset in offsets:
        # a change in cycle k is sampled at its end, shows on the
        # synchronized line in k + 2 and on the conditioned one L later
        k = a + offset - 2 - filter_len
        level ^= 1
        wave.set(bench.edge_ps(k) / 1000 + 7, SCLK, level)
    assert level == 0
    t_cs = bench.edge_ps(a + max(offsets) + filter_len + 12) / 1000 + 5
    bits = [[rng.randrange(2) for _ in range(16)] for _ in range(2)]
    mode0_transfer(wave, t_cs, t_cs + 67, 60, bits[0], bits[1])
    wave.t = t_cs + 16 * 120 + 400
    task = cocotb.start_soon(bench.play(wave))
    while bench.cycle_now() < a:
        await FallingEdge(dut.clk_i)
    assert bench.cycle_now() == a
    dut.arm_i.value = 1
    bench.arm_log.append((a, 1))
    await task
    await ClockCycles(dut.clk_i, 20)
    count = int(dut.stray_cnt_o.value)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session = pred.sessions[index]
    assert session.arm_cycle == a
    records = bench.check_session(session, glb)
    bench.check_trig(pred, first=a)
    bench.check_stray(pred)
    bench.check_axi()
    after = sum(1 for offset in offsets if offset >= 1)
    await bench.set_arm(0)
    return [SpiRecord.unpack(r) for r in records[:2]], count, after


@cocotb.test()
async def test_stray_across_arm(dut):
    """Stray edges (chip select inactive) before an arm, in its cycle and
    after it, then a transfer (spec 4.5): an arm clears stray_cnt_o and the
    pending stray flag, and an edge in the arm cycle is neither counted nor
    flagged, so the first word's records carry the flag exactly when an
    edge came after the arm cycle, and stray_cnt_o counts exactly those
    edges; at filter lengths 0 and 3 (the edge reaches the conditioned
    clock L cycles later). Memory, trig_o and stray_cnt_o in every cycle
    against the model, and the flag and count against the spec directly.
    Cover points: cp_stray_count, cp_stray_flag, cp_stray_before_arm."""
    bench = SpiBench(dut, "spi-stray-across-arm")
    await bench.start()
    cases = [([-6, -4], 0), ([-2, -1], 0), ([-1, 0], 0), ([0, 1], 0), ([1, 3], 0),
             ([-3, 0, 2, 5], 0), ([-9, -7, 2, 4, 6, 8, 10, 12], 0),
             ([-8, -4], 3), ([-4, 0], 3), ([0, 4], 3), ([-5, 1, 5, 9], 3)]
    flagged = 0
    for index, (offsets, filter_len) in enumerate(cases):
        recs, count, after = await stray_arm_case(bench, index, offsets, filter_len)
        where = f"L {filter_len}, stray edges at {offsets} from the arm"
        assert len(recs) == 2 and recs[0].sof and recs[0].line == 0, f"{where}: {recs}"
        assert count == after, f"{where}: stray_cnt_o {count}, {after} edges after the arm"
        assert [r.stray for r in recs] == [int(after > 0)] * 2, \
            f"{where}: stray flag {[r.stray for r in recs]} with {after} edges after the arm"
        flagged += int(after > 0)
        bench.log.info("%s: stray_cnt_o %d, flag %d", where, count, recs[0].stray)
    assert 0 < flagged < len(cases)
    for name in ("cp_stray_count", "cp_stray_flag", "cp_stray_before_arm"):
        bench.cover(name)


async def sent_transfers(bench, cs_pol, nbits_list, width=8, half=60):
    """Mode 0 transfers of random bits, the clock back at its idle level
    after each: no clock edge outside them. Returns the words sent."""
    rng = bench.rng
    wave = bench.wave(30)
    sent = []
    for nbits in nbits_list:
        bm = [rng.randrange(2) for _ in range(nbits)]
        bs = [rng.randrange(2) for _ in range(nbits)]
        wave.idle(rng.randrange(20))
        wave.transfer(0, cs_pol, bm, bs, half, legal_skew(rng, half), legal_skew(rng, half),
                      gap=half + 60)
        sent.append(expected_words(bm, bs, width, 0))
    await bench.play(wave)
    return sent


@cocotb.test()
async def test_stray_cs_active_idle(dut):
    """Clock edges while chip select is active and no transfer runs (spec
    4.5): active when the decoder is enabled (edges while still disabled
    are not counted) and active after a polarity change on a steady line.
    Each such edge is a stray edge: stray_cnt_o counts exactly the edges the
    bench made there, and the next transfer's first word, and only it,
    carries the stray flag; chip select is released and the transfers run
    with no other clock edge, and a transfer before each stretch takes any
    earlier flag. Memory, trig_o and stray_cnt_o against the model, the
    words and their flags against what was sent.
    Cover point: cp_stray_cs_active_idle."""
    bench = SpiBench(dut, "spi-stray-cs-active-idle")
    bus = BusCfg(enable=1, width=8, trig_word_n=1)
    await setup(bench, bus)
    sent = []          # per transfer: (words, stray flag expected on its first word)
    count = 0
    sent.append(((await sent_transfers(bench, 0, [8]))[0], 0))
    # chip select active at enable
    off = bus.copy()
    off.enable = 0
    await bench.apply(off, RING)
    await ClockCycles(dut.clk_i, 4)
    wave = bench.wave(20)
    wave.set(wave.t, CS, 0)
    wave.idle(100)
    wave.stray(4)            # disabled: not counted
    await bench.play(wave)
    await bench.apply(bus, RING)
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.stray_cnt_o.value) == count, "edges of a disabled decoder counted"
    wave = bench.wave(20)
    wave.stray(6)
    await bench.play(wave)
    count += 6
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.stray_cnt_o.value) == count, \
        f"stray_cnt_o {int(dut.stray_cnt_o.value)}: six edges with CS active at enable"
    wave = bench.wave(20)
    wave.set(wave.t, CS, 1)
    wave.idle(200)
    await bench.play(wave)
    for words, flag in zip(await sent_transfers(bench, 0, [16, 8]), (1, 0)):
        sent.append((words, flag))
    # chip select active after a polarity change on a steady line (high)
    high = bus.copy()
    high.cs_pol = 1
    await bench.apply(high, RING)
    await ClockCycles(dut.clk_i, 6)
    wave = bench.wave(20)
    wave.stray(8, half_ns=30)
    await bench.play(wave)
    count += 8
    await ClockCycles(dut.clk_i, 6)
    assert int(dut.stray_cnt_o.value) == count, \
        f"stray_cnt_o {int(dut.stray_cnt_o.value)}: eight edges after the polarity change"
    wave = bench.wave(20)
    wave.set(wave.t, CS, 0)
    wave.idle(200)
    await bench.play(wave)
    for words, flag in zip(await sent_transfers(bench, 1, [8, 16, 8]), (1, 0, 0)):
        sent.append((words, flag))
    await ClockCycles(dut.clk_i, 50)
    await bench.disarm_and_drain()
    assert int(dut.stray_cnt_o.value) == count
    pred = bench.predict()
    session, records = finish_checks(bench, pred)
    got = [(m, s, bits, rec.stray) for m, s, bits, rec in words_of(records)]
    want = [(m, s, bits, flag if i == 0 else 0) for words, flag in sent
            for i, (m, s, bits) in enumerate(words)]
    assert got == want, f"words in memory {got}, sent (with the stray flag) {want}"
    flagged = [SpiRecord.unpack(r) for r in records if SpiRecord.unpack(r).stray]
    assert len(flagged) == 4 and all(r.sof for r in flagged)
    bench.cover("cp_stray_cs_active_idle")


def signed_ts(ts):
    return ts - (1 << 40) if ts >= 1 << 39 else ts


async def arm_filter_case(bench, index, len_before, len_after, cs_at, sclk_at, half, apply_at):
    """One capture: an apply that changes filter_len from len_before to
    len_after in cycle a + apply_at and the arm in cycle a. Transfer 1 (two
    words) has its CS assertion and first sampling edge first sampled at the
    ends of cycles a + cs_at and a + sclk_at, its first data bits two cycles
    before its CS assertion; transfer 2 (one word) follows. trig_word_n = 1.
    With cs_at >= apply_at + 2 every line change of transfer 1 reaches the
    synchronized lines after the adoption cycle a + apply_at + 1, so the
    change is adopted there (spec 2.2). Returns the number of words on which
    the C of the arm cycle would decide otherwise, and a line for the log."""
    dut, rng = bench.dut, bench.rng
    glb = GlbCfg(ring_base=0x3000_0000 + 0x10000 * index, ring_size=1 << 16, pre_depth=32,
                 flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 12)
    before = BusCfg(enable=1, width=8, filter_len=len_before, trig_word_n=1)
    after = BusCfg(enable=1, width=8, filter_len=len_after, trig_word_n=1)
    await bench.apply(before, glb)
    await ClockCycles(dut.clk_i, 40)
    a = bench.cycle_now() + 30
    edge_a = bench.edge_ps(a) / 1000
    wave = bench.wave(0)
    bits1 = [[rng.randrange(2) for _ in range(16)] for _ in range(2)]
    bits2 = [[rng.randrange(2) for _ in range(8)] for _ in range(2)]
    samples1, t_rel1 = mode0_transfer(wave, edge_a + 20 * cs_at + 7, edge_a + 20 * sclk_at + 13,
                                      half, bits1[0], bits1[1])
    t_cs2 = t_rel1 + 2 * half + 600
    samples2, t_rel2 = mode0_transfer(wave, t_cs2, t_cs2 + half + 4, half, bits2[0], bits2[1])
    wave.t = t_rel2 + 4 * half
    task = cocotb.start_soon(bench.play(wave))
    for cycle in range(a + min(apply_at, 0), a + max(apply_at, 0) + 1):
        while bench.cycle_now() < cycle:
            await FallingEdge(dut.clk_i)
        assert bench.cycle_now() == cycle
        if cycle == a + apply_at:
            dut.bus_cfg_i.value = after.flat()
            dut.glb_cfg_i.value = glb.pack()
            dut.cfg_apply_i.value = 1
            bench.apply_log.append((cycle, after.copy(), GlbCfg(**vars(glb))))
        if cycle == a:
            dut.arm_i.value = 1
            bench.arm_log.append((cycle, 1))
        await FallingEdge(dut.clk_i)
        dut.cfg_apply_i.value = 0
    await task
    await ClockCycles(dut.clk_i, 40)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session = pred.sessions[index]
    assert session.arm_cycle == a
    records = bench.check_session(session, glb)
    bench.check_trig(pred, first=a)
    bench.check_stray(pred)
    bench.check_axi()
    where = (f"L {len_before} -> {len_after} applied at {apply_at:+d}, CS at {cs_at:+d}, "
             f"first edge at {sclk_at:+d}")
    changes = [n for n, out in enumerate(pred.outs) if out["change"] and n > a + apply_at]
    assert changes, f"{where}: the model never adopts the apply"
    if cs_at >= apply_at + 2:
        # no line change inside a filter in the adoption cycle (spec 2.2)
        assert changes[0] == a + apply_at + 1, \
            f"{where}: model change in a{changes[0] - a:+d}, apply in a{apply_at:+d}"
    # The words sent, with the cycle at whose end each first sampling edge
    # was first sampled, against the model's words of this capture.
    sent = [(samples1[0], bits1[0][:8], bits1[1][:8]), (samples1[8], bits1[0][8:], bits1[1][8:]),
            (samples2[0], bits2[0], bits2[1])]
    words = [w for w in pred.words if w.cycle > a - 40]
    assert len(words) == 3 and all(w.full for w in words), f"{where}: model words {words}"
    spec_mem = []
    c_arm = 2 + len_before
    disagree = 0
    for (t_first, bm, bs), w in zip(sent, words):
        s = sample_cycle(bench, t_first)
        mosi, miso = word_value(bm, 0, 8), word_value(bs, 0, 8)
        assert (w.mosi, w.miso) == (mosi, miso), f"{where}: model word {w}, sent {mosi:#x}"
        # C of the first-bit cycle: 2 plus the shorter of its filter length
        # and the previous cycle's (spec 4.4)
        c_first = w.c_first
        assert c_first in (2 + min(len_before, len_after), 2 + w.filter_len), \
            f"{where}: model C {c_first}"
        # spec 4.4: kept when the corrected time of the first-bit cycle is
        # after the arm and no arm came during the word
        assert w.valid == 1 - stale_by_timestamp(w.first_bit_cycle, w.cycle, c_first, [a]), \
            f"{where}: model word {w} against spec 4.4"
        ts = signed_ts(w.ts) if w.first_bit_cycle > a else None
        if ts is not None:
            assert w.valid == int(ts >= 0), f"{where}: kept {w.valid} with timestamp {ts}"
            disagree += int((w.first_bit_cycle - a - 1 < c_arm) != (ts < 0))
        if s >= a + apply_at:
            # filter_len unchanged since the edge reached the synchronizer:
            # kept exactly when it was first sampled after the arm cycle, with
            # ts counting from the arm (spec 4.4)
            assert w.valid == int(s > a), f"{where}: edge sampled at a{s - a:+d}, kept {w.valid}"
            if s > a:
                assert ts == s - a - 1, f"{where}: ts {ts}, edge sampled at a{s - a:+d}"
        elif ts is not None:
            # spec 2.2, 4.4: a length never changes while a change is inside
            # a filter, so an edge that passed at its first try is exact
            true = s - a - 1
            assert ts == true, f"{where}: ts {ts}, edge at ts {true}"
        if w.valid:
            spec_mem += [(w.ts & REC_TS_MASK, 0, mosi), (w.ts & REC_TS_MASK, 1, miso)]
    got = [(r.ts, r.line, r.data) for r in (SpiRecord.unpack(v) for v in records)]
    assert got == spec_mem, f"{where}: memory {got}, by the timestamps {spec_mem}"
    for r in (SpiRecord.unpack(v) for v in records):
        # a timestamp before the arm would have wrapped to near 2^34
        assert r.ts < 1 << 33, f"{where}: a stored record from before the arm: {r}"
    assert [t for t, _, _ in got] == sorted(t for t, _, _ in got), f"{where}: order"
    await bench.set_arm(0)
    return disagree, (f"{where}: first edges sampled at a{sample_cycle(bench, sent[0][0]) - a:+d}"
                      f", change adopted in a{changes[0] - a:+d}, kept "
                      f"{[w.valid for w in words]}, ts {[signed_ts(w.ts) for w in words]}")


@cocotb.test()
async def test_arm_filter_change(dut):
    """filter_len grown (1 -> 15) and shrunk (15 -> 0) by an apply near the
    arm, with chip select and the first sampling edge of a transfer first
    sampled at cycles around the arm (spec 4.4, 2.2, 9). Growths: the apply
    in the arm cycle, one cycle before it or one after, SCLK phases of 400
    ns (legal at both lengths): the growth is adopted in the first cycle
    after the apply in which no filter holds a line change, after the
    transfer when its chip-select assertion is inside the filter then.
    Shrinks: the apply from four
    cycles before the arm to one after it, SCLK phases of 40 ns (legal at
    length 0 only), every line change of the transfer reaching the
    synchronizer after the adoption cycle, so the shrink is adopted in the
    cycle after the apply (checked on the model) and the transfer runs at
    length 0. Memory, trig_o and stray_cnt_o against the model in every
    capture; and read from the spec directly: a word is kept exactly when
    its timestamp is not before the arm, a word whose first sampling edge
    was first sampled at the end of the apply cycle or later is kept
    exactly when that edge was first sampled after the arm cycle, with the
    timestamp counted from it, any other word's timestamp is exact, and no
    stored record precedes its arm. Both the growths and the shrinks
    include words on which the C of the arm cycle would decide otherwise.
    Cover point: cp_arm_filter_change."""
    bench = SpiBench(dut, "spi-arm-filter-change")
    await bench.start()
    cases = [(1, 15, cs, sclk, 400, 0) for cs, sclk in
             ((-2, -1), (-1, 0), (-1, 1), (0, 1), (0, 2), (1, 2), (2, 4))]
    cases += [(1, 15, -1, 0, 400, -1), (1, 15, 0, 1, 400, 1)]
    # (CS, first sampling edge, apply) from the arm: CS at least two cycles
    # after the apply, since the first data bits lead it by two
    cases += [(15, 0, cs, sclk, 40, apply_at) for cs, sclk, apply_at in
              ((-2, -1, -4), (-1, 0, -3), (0, 1, -2), (1, 2, -1), (2, 3, 0), (3, 4, 0),
               (2, 5, 0), (6, 8, 0), (3, 4, 1), (3, 5, 1))]
    disagree = {1: 0, 15: 0}
    for index, case in enumerate(cases):
        count, line = await arm_filter_case(bench, index, *case)
        disagree[case[0]] += count
        bench.log.info("%s", line)
    bench.log.info("words on which the C of the arm cycle would decide otherwise: grown %d, "
                   "shrunk %d", disagree[1], disagree[15])
    assert disagree[1] > 0 and disagree[15] > 0
    bench.cover("cp_arm_filter_change")


def phase_ns(filter_len):
    """A SCLK phase that meets spec 8 at this filter length, with room."""
    return max(2, filter_len + 1) * 20 + 10


async def ts_order_case(bench, index, len_old, len_new, mode, gap, r_cs, r_sclk,
                        apply_delay=None):
    """One capture (spec 9, "first SCLK edge in the sample of the CS
    assertion", and 4.4): under filter_len len_old a transfer of two words,
    then a transfer of one bit (a partial word); chip select inactive for
    ``gap`` cycles; then chip select asserted and the first SCLK edge in
    the same sample (raw changes at r_cs and r_sclk ns into cycle k), and
    an apply of len_new in cycle k + apply_delay (default len_old). Both
    show on the synchronized lines from k + 2 and pass the filter under
    len_old in X = k + 2 + len_old, so with apply_delay from 2 to len_old
    the change is held by the filters from the cycle after the apply to X -
    1 and then by that transfer, and adopted after its release (spec 2.2).
    That transfer has one word (phases legal under both lengths), and one
    more transfer follows under len_new. Returns the records in memory, the
    model's prediction, the arm cycle, k, the bits sent in that word, the
    cycle at whose end its first sampling edge was first sampled, and the
    apply cycle, the cycle at whose end that transfer's release was first
    sampled and, per word sent (five), the cycle at whose end its first
    sampling edge was first sampled."""
    dut, rng = bench.dut, bench.rng
    glb = GlbCfg(ring_base=0x1400_0000 + 0x10000 * index, ring_size=1 << 16, pre_depth=32,
                 flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 12)
    old = BusCfg(enable=1, mode=mode, width=4, filter_len=len_old, trig_word_n=1)
    new = BusCfg(enable=1, mode=mode, width=4, filter_len=len_new, trig_word_n=1)
    await bench.apply(old, glb)
    await ClockCycles(dut.clk_i, 4)
    await move_idle(bench, mode, 0)
    await ClockCycles(dut.clk_i, 2 * len_old + 4)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 30)
    cpol, cpha = mode >> 1, mode & 1
    half_old, half_new = phase_ns(len_old), phase_ns(len_new)
    half_both = phase_ns(max(len_old, len_new))
    apply_delay = len_old if apply_delay is None else apply_delay
    wave = bench.wave(20)
    first_samples = wave.transfer(mode, 0, [rng.randrange(2) for _ in range(8)],
                                  [rng.randrange(2) for _ in range(8)], half_old, 5, -5,
                                  gap=half_old + 40)
    firsts = [first_samples[0], first_samples[4]]
    # one bit: assertion, two clock edges (the sampling one first with
    # CPHA 0, second with CPHA 1), release
    t = wave.nudge(wave.t)
    wave.set(t - 15, MOSI, rng.randrange(2))
    wave.set(t - 15, MISO, rng.randrange(2))
    wave.set(t, CS, 0)
    wave.set(t + half_old, SCLK, 1 - cpol)
    firsts.append(wave.nudge(t + (2 if cpha else 1) * half_old))
    if cpha:
        wave.set(t + half_old + 5, MOSI, rng.randrange(2))
    wave.set(t + 2 * half_old, SCLK, cpol)
    t_rel = t + 3 * half_old
    wave.set(t_rel, CS, 1)
    k = sample_cycle(bench, wave.nudge(t_rel)) + gap
    # whole ns, as the rest of the wave (rising edge k to within a ps)
    t_k = round(bench.edge_ps(k) / 1000)
    assert t_k > t_rel + 5
    # the transfer with the setup violated: chip select and the first clock
    # edge in the sample of cycle k, four bits; every later edge under the
    # new length. Data changes a little after each launch edge (bit 0's
    # before the assertion with CPHA 0).
    bits = [[rng.randrange(2) for _ in range(4)] for _ in range(2)]
    if not cpha:
        wave.set(t_k - 12, MOSI, bits[0][0])
        wave.set(t_k - 12, MISO, bits[1][0])
    wave.set(t_k + r_cs, CS, 0)
    samples = []
    for j in range(8):
        t_edge = t_k + r_sclk + j * half_both
        wave.set(t_edge, SCLK, (1 - cpol) if j % 2 == 0 else cpol)
        if j % 2 == cpha:
            samples.append(wave.nudge(t_edge))
        else:
            bit = (j + 1) // 2 if not cpha else j // 2
            if bit < 4:
                wave.set(t_edge + 5, MOSI, bits[0][bit])
                wave.set(t_edge + 5, MISO, bits[1][bit])
    t_rel2 = t_edge + half_both
    wave.set(t_rel2, CS, 1)
    wave.t = t_rel2 + half_both + 40
    firsts.append(samples[0])
    last_samples = wave.transfer(mode, 0, [rng.randrange(2) for _ in range(4)],
                                 [rng.randrange(2) for _ in range(4)], half_new, 5, -5,
                                 gap=half_new + 40)
    firsts.append(last_samples[0])
    task = cocotb.start_soon(bench.play(wave))
    apply_at = k + apply_delay
    await bench.apply_in(apply_at, new, glb)
    await task
    await ClockCycles(dut.clk_i, 20)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session = pred.sessions[index]
    records = bench.check_session(session, glb)
    bench.check_trig(pred, first=session.arm_cycle)
    bench.check_stray(pred)
    bench.check_axi()
    await bench.set_arm(0)
    return ([SpiRecord.unpack(r) for r in records], pred, session.arm_cycle, k, bits,
            sample_cycle(bench, samples[0]),
            (apply_at, sample_cycle(bench, wave.nudge(t_rel2)),
             [sample_cycle(bench, t) for t in firsts]))


def check_held_to_release(pred, len_old, k, apply_at, release, where):
    """Spec 2.2 on the model: a changing apply in cycle apply_at, with chip
    select and the first SCLK edge on the synchronized lines from k + 2 and
    passing the filter of length len_old in X = k + 2 + len_old, waits at
    the decoder's idle point while they are inside the filter (held by a
    filter from the cycle after the apply to X - 1), then for the transfer
    X starts, and is adopted in the cycle after its release shows on the
    conditioned chip select (release first sampled at the end of
    ``release``); the model's adoption cycles against that."""
    x = k + 2 + len_old
    held = [n for n in range(apply_at + 1, x) if not pred.outs[n]["held_change"]]
    assert not held, f"{where}: model: the apply not held by a filter in cycles {held}"
    release_seen = release + 2 + len_old
    changes = [n for n, out in enumerate(pred.outs) if out["change"] and n > apply_at]
    assert changes and changes[0] == release_seen + 1, \
        f"{where}: model: change in cycles {changes[:3]}, the release shows in {release_seen}"
    return changes[0]


def check_exact(recs, firsts, arm, where):
    """Every record's timestamp is the cycle at whose end its word's first
    sampling edge was first sampled, counted from the arm (spec 4.4): none
    late, none early; MOSI then MISO record per word, with one timestamp."""
    heads = [r for r in recs if r.line == 0]
    assert len(heads) == len(firsts), f"{where}: {len(heads)} words in memory, {len(firsts)} sent"
    want = [first - arm - 1 for first in firsts]
    got = [r.ts for r in heads]
    late = sum(g > w for g, w in zip(got, want))
    early = sum(g < w for g, w in zip(got, want))
    assert got == want, \
        f"{where}: timestamps {got}, first sampling edges at {want} ({late} late, {early} early)"
    pairs = [(recs[i].line, recs[i + 1].line, recs[i + 1].ts - recs[i].ts)
             for i in range(0, len(recs), 2)]
    assert len(recs) == 2 * len(heads) and all(pair == (0, 1, 0) for pair in pairs), \
        f"{where}: (line, line, ts difference) per word {pairs}"


@cocotb.test()
async def test_setup_violation_growth(dut):
    """Timestamp order under the bad input of spec 9: chip select asserted
    and the first SCLK edge in the same sample (setup violated), with a
    growth of filter_len applied so that its adoption would come in the
    cycle before both pass the filter under the old length: the growth is
    held while they are inside the filter and then by the transfer they
    start, and adopted after its release (spec 2.2, checked on the model),
    so that transfer is decoded under the old length. Random growths (from
    1 and 2 to lengths up to 15, and others), modes, gaps after the
    previous transfer (a partial word) and sub-cycle phases of the two line
    changes, assertions on. Memory, trig_o and stray_cnt_o against the
    model in every capture; read from the spec directly: the timestamps in
    memory never decrease, the word of that transfer is kept, decoded from
    its first edge, corrected with the length it passed under (C = 2 +
    L_old with CPHA 0), and every word's timestamp is exact (the cycle at
    whose end sclk_i was first sampled at the level of its first sampling
    edge, from the arm). The cases include ones in which a correction with
    the new length would have put that word before the previous
    transfer's word. Cover point: cp_cfg_hold_filter (held into the
    transfer)."""
    bench = SpiBench(dut, "spi-setup-violation-growth")
    rng = bench.rng
    await bench.start()
    cases = [(1, 15, 0), (1, 15, 2), (2, 15, 0), (1, 9, 2)]
    while len(cases) < 16:
        len_old = rng.choice([1, 1, 2, 3, rng.randint(1, 13)])
        cases.append((len_old, rng.randint(len_old + 1, 15), rng.choice([0, 2, 1, 3])))
    critical = 0
    for index, (len_old, len_new, mode) in enumerate(cases):
        gap = rng.randint(len_old + 1, len_old + 4)
        r_cs, r_sclk = rng.sample(range(1, 20), 2)
        recs, pred, arm, k, bits, first_sampled, (apply_at, release, firsts) = \
            await ts_order_case(bench, index, len_old, len_new, mode, gap, r_cs, r_sclk)
        where = (f"L {len_old} -> {len_new}, mode {mode}, gap {gap}, CS at +{r_cs} ns, "
                 f"SCLK at +{r_sclk} ns of cycle {k}")
        stamps = [r.ts for r in recs]
        assert stamps == sorted(stamps), f"{where}: timestamps in memory {stamps}"
        heads = [r for r in recs if r.line == 0]
        assert len(heads) == 5, f"{where}: {len(heads)} words in memory, 5 sent"
        word = heads[3]
        assert word.sof and not word.partial, f"{where}: {word}"
        assert word.data == word_value(bits[0], 0, 4), f"{where}: {word}, sent {bits[0]}"
        # exact: the cycle at whose end sclk_i was first sampled at the level
        # of the first sampling edge, counted from the arm (with CPHA 0 that
        # edge is the one in the sample of the assertion, cycle k)
        assert word.ts == first_sampled - arm - 1, \
            f"{where}: ts {word.ts}, first sampling edge sampled at {first_sampled - arm - 1}"
        if not mode & 1:
            assert first_sampled == k
            model_word = [w for w in pred.words if w.valid and w.cycle > arm][3]
            assert model_word.c_first == 2 + len_old, f"{where}: C {model_word.c_first}"
        check_exact(recs, firsts, arm, where)
        change = check_held_to_release(pred, len_old, k, apply_at, release, where)
        prev = heads[2]
        critical += int(word.ts - (len_new - len_old) < prev.ts)
        bench.log.info("%s: ts %s, previous word %d, by the new length alone %d, adopted %d "
                       "cycles after the apply", where, [r.ts for r in heads], prev.ts,
                       word.ts - (len_new - len_old), change - apply_at)
    bench.log.info("%d of %d cases in which the new length alone would break the order",
                   critical, len(cases))
    assert critical >= 3, f"only {critical} order-critical cases"
    bench.cover("cp_cfg_hold_filter")


@cocotb.test()
async def test_filter_shrink_held(dut):
    """The same input with filter_len shrunk (15 -> 0, 15 -> 2 and random)
    by an apply while chip select and the first SCLK edge are inside the
    filter (spec 2.2, 4.4, 9): the shrink is held by the filters until both
    pass under the old length, then by the transfer they start, and adopted
    in the cycle after its release shows (checked on the model); the
    transfer after it runs under the new length with phases legal only
    there. Memory, trig_o and stray_cnt_o against the model in every
    capture; read from the spec directly: the timestamps in memory never
    decrease, that word is kept, decoded from its first edge, and every
    word's timestamp is exact (none late, none early). Cover point:
    cp_cfg_hold_filter (held into the transfer)."""
    bench = SpiBench(dut, "spi-filter-shrink-order")
    rng = bench.rng
    await bench.start()
    cases = [(15, 0, 0), (15, 2, 0), (15, 0, 2), (15, 2, 1)]
    while len(cases) < 10:
        len_old = rng.randint(3, 15)
        cases.append((len_old, rng.randint(0, len_old - 2), rng.choice([0, 2, 1, 3])))
    for index, (len_old, len_new, mode) in enumerate(cases):
        gap = rng.randint(len_old + 1, len_old + 4)
        r_cs, r_sclk = rng.sample(range(1, 20), 2)
        apply_delay = rng.randint(2, len_old)
        recs, pred, arm, k, bits, first_sampled, (apply_at, release, firsts) = \
            await ts_order_case(bench, index, len_old, len_new, mode, gap, r_cs, r_sclk,
                                apply_delay)
        where = (f"L {len_old} -> {len_new} applied in k + {apply_delay}, mode {mode}, gap "
                 f"{gap}, CS at +{r_cs} ns, SCLK at +{r_sclk} ns of cycle {k}")
        stamps = [r.ts for r in recs]
        assert stamps == sorted(stamps), f"{where}: timestamps in memory {stamps}"
        heads = [r for r in recs if r.line == 0]
        assert len(heads) == 5, f"{where}: {len(heads)} words in memory, 5 sent"
        word = heads[3]
        assert word.sof and not word.partial, f"{where}: {word}"
        assert word.data == word_value(bits[0], 0, 4), f"{where}: {word}, sent {bits[0]}"
        assert word.ts == first_sampled - arm - 1, \
            f"{where}: ts {word.ts}, first sampling edge sampled at {first_sampled - arm - 1}"
        check_exact(recs, firsts, arm, where)
        change = check_held_to_release(pred, len_old, k, apply_at, release, where)
        bench.log.info("%s: ts %s, first sampling edges at %s, adopted %d cycles after the "
                       "apply", where, [r.ts for r in heads], [f - arm - 1 for f in firsts],
                       change - apply_at)
    bench.log.info("%d cases, %d words: every timestamp exact", len(cases), 5 * len(cases))
    bench.cover("cp_cfg_hold_filter")


# ------------------------------------------------------------------ triggers
TRIG_RING = GlbCfg(ring_base=0x2000_0000, ring_size=1 << 20, pre_depth=16, flush_timeout=20,
              trig_mode=TRIG_PULSE)


def bits_of(value, width, lsb_first):
    return [(value >> (k if lsb_first else width - 1 - k)) & 1 for k in range(width)]


def matches(word, pat, mask, width):
    keep = mask & ((1 << width) - 1)
    return (word & keep) == (pat & keep)


def scan_hits(transfer_words, bus):
    """Expected hits (transfer index, word index) from the words sent, per
    spec 5.1 read directly: full words only, history within a transfer."""
    width = min(max(bus.width, 4), 16)
    lp = min(bus.pat_len, 4)
    hits = set()
    for t, (words, partial_bits) in enumerate(transfer_words):
        for j in range(len(words)):
            hit = False
            if lp and j + 1 >= lp:
                seq = words[j - lp + 1:j + 1]
                hit = all(matches(seq[i][0], bus.pat_mosi[i], bus.mask_mosi[i], width)
                          and matches(seq[i][1], bus.pat_miso[i], bus.mask_miso[i], width)
                          for i in range(lp))
            if bus.trig_word_n and j == bus.trig_word_n - 1:
                hit = True
            if hit:
                hits.add((t, j))
        if partial_bits and bus.trig_partial_en:
            hits.add((t, len(words)))
    return hits


class Trig:
    def __init__(self, dut, name):
        self.bench = SpiBench(dut, name)
        self.rng = self.bench.rng
        self.blocks = []     # (bus, transfer words, first cycle, last cycle)

    async def start(self):
        bench = self.bench
        await bench.start()
        bench.clear_memory(TRIG_RING.ring_base, 1 << 16)
        await bench.apply(BusCfg(enable=1), TRIG_RING)
        await ClockCycles(bench.dut.clk_i, 4)
        await bench.set_arm(1)
        await ClockCycles(bench.dut.clk_i, 6)

    async def block(self, bus, transfers, half=40):
        """transfers: [(words [(mosi, miso)], partial bits [(mosi bit, miso bit)])]."""
        bench, rng = self.bench, self.rng
        await bench.apply(bus, TRIG_RING)
        await ClockCycles(bench.dut.clk_i, 4)
        mode, cs_pol = bus.mode & 3, bus.cs_pol
        wave = bench.wave(20)
        wave.set(wave.t, CS, 1 - cs_pol)
        wave.set(wave.t + 30, SCLK, (mode >> 1) & 1)
        wave.idle(200)
        await bench.play(wave)
        first = bench.cycle_now()
        width = min(max(bus.width, 4), 16)
        wave = bench.wave(20)
        for words, partial in transfers:
            bm, bs = [], []
            for mosi, miso in words:
                bm += bits_of(mosi, width, bus.lsb_first)
                bs += bits_of(miso, width, bus.lsb_first)
            bm += [p[0] for p in partial]
            bs += [p[1] for p in partial]
            wave.idle(rng.randrange(20))
            d = rng.choice([-(half - 22), half - 2, 0])
            wave.transfer(mode, cs_pol, bm, bs, half, d, d, gap=half + 60)
        await bench.play(wave)
        await ClockCycles(bench.dut.clk_i, 10)
        self.blocks.append((bus, transfers, first, bench.cycle_now()))

    def rand_word(self, width):
        return (self.rng.randrange(1 << width), self.rng.randrange(1 << width))

    async def finish(self, expect_latency):
        bench = self.bench
        await ClockCycles(bench.dut.clk_i, 30)
        await bench.disarm_and_drain()
        pred = bench.predict()
        session = pred.sessions[0]
        bench.check_session(session, TRIG_RING)
        observed = bench.check_trig(pred)
        bench.check_stray(pred)
        bench.check_axi()
        latencies = {}
        total_hits = 0
        for bus, transfers, first, last in self.blocks:
            words = [w for w in pred.words if first <= w.cycle <= last]
            # group the model's words by transfer (sof starts one)
            per_t, current = [], None
            for w in words:
                if w.sof:
                    current = []
                    per_t.append(current)
                current.append(w)
            assert len(per_t) == len(transfers), \
                f"block at {first}: model saw {len(per_t)} transfers, {len(transfers)} sent"
            got = {(t, j) for t, ws in enumerate(per_t) for j, w in enumerate(ws) if w.hit}
            want = scan_hits(transfers, bus)
            assert got == want, (f"block at cycle {first}: model hits {sorted(got)}, "
                                 f"scan of the words sent {sorted(want)}")
            total_hits += len(got)
            # S2: trig_o against the sampling edge of the last bit on the
            # synchronized clock (for a partial word: the release on the
            # synchronized CS).
            samp_level = int(bus.mode & 3 in (0, 3))
            act = bus.cs_pol
            for w in words:
                if not w.hit:
                    continue
                c = w.cycle
                if w.partial:
                    while not ((pred.sync[c] >> CS) & 1 != act
                               and (pred.sync[c - 1] >> CS) & 1 == act):
                        c -= 1
                else:
                    while not ((pred.sync[c] >> SCLK) & 1 == samp_level and
                               (pred.sync[c - 1] >> SCLK) & 1 != samp_level):
                        c -= 1
                rise = next(n for n in range(w.cycle, w.cycle + 8) if observed[n])
                key = ("partial" if w.partial else "nth" if bus.trig_word_n else
                       f"pat{bus.pat_len}", bus.mode & 3, min(max(bus.width, 4), 16),
                       bus.filter_len)
                latencies.setdefault(key, set()).add(rise - c)
        figures = sorted({v for vals in latencies.values() for v in vals})
        bench.log.info("S2: %d hits; latency from the synchronized sampling edge: %s clocks "
                       "(per kind, mode, width, filter: %s)", total_hits, figures,
                       {k: sorted(v) for k, v in sorted(latencies.items())})
        for key, vals in latencies.items():
            assert vals == {expect_latency(key[3])}, f"{key}: latency {sorted(vals)}"
            assert max(vals) <= 3, f"{key}: latency {sorted(vals)} above the requirement's 3"
        return pred, total_hits


def pattern_transfers(trig, bus, count, seq_prob=0.5, max_words=6, lead=None):
    """Random transfers of full words that contain the pattern's sequence
    (with its masked-off bits random) in about seq_prob of them."""
    rng = trig.rng
    width = min(max(bus.width, 4), 16)
    lp = min(bus.pat_len, 4)
    out = []
    for _ in range(count):
        words = [trig.rand_word(width) for _ in range(rng.randint(1, max_words))]
        if lp and rng.random() < seq_prob:
            seq = []
            for i in range(lp):
                mm, ms = trig.rand_word(width)
                mm = (mm & ~bus.mask_mosi[i]) | (bus.pat_mosi[i] & bus.mask_mosi[i])
                ms = (ms & ~bus.mask_miso[i]) | (bus.pat_miso[i] & bus.mask_miso[i])
                seq.append((mm & ((1 << width) - 1), ms & ((1 << width) - 1)))
            pos = rng.randint(0, len(words))
            words = words[:pos] + seq + words[pos:]
        out.append((words, []))
    return out


@cocotb.test()
async def test_patterns(dut):
    """Pattern lengths 1..4 on MOSI, MISO and both under random masks, every
    mode, widths 4, 8, 13, 16, MSB/LSB first, both CS polarities; overlaps,
    a sequence split by a release, mask bits above the width; trigger
    latency one clock after the synchronized sampling edge everywhere.
    Cover points: cp_pattern_len_1_4, cp_pattern_overlap,
    cp_pattern_across_cs, cp_pattern_mask_above_width,
    cp_trigger_first_record, cp_s2_trig_latency (patterns)."""
    trig = Trig(dut, "spi-trig-patterns")
    rng = trig.rng
    await trig.start()
    index = 0
    for mode in range(4):
        for width in (4, 8, 13, 16):
            for where in ("mosi", "miso", "both"):
                lp = 1 + index % 4
                index += 1
                full = (1 << width) - 1
                bus = BusCfg(enable=1, mode=mode, width=width, lsb_first=rng.randrange(2),
                             cs_pol=rng.randrange(2), pat_len=lp)
                for i in range(lp):
                    # a few mask bits off; bits above the width set at random
                    above = rng.randrange(1 << 16) & ~full
                    if where in ("mosi", "both"):
                        bus.mask_mosi[i] = (full & ~(1 << rng.randrange(width))) | above
                        bus.pat_mosi[i] = rng.randrange(1 << 16)
                    if where in ("miso", "both"):
                        bus.mask_miso[i] = (full & ~(1 << rng.randrange(width))) | above
                        bus.pat_miso[i] = rng.randrange(1 << 16)
                await trig.block(bus, pattern_transfers(trig, bus, 4))
    # overlapping occurrences: pattern A A, words A A A (and A A A A)
    bus = BusCfg(enable=1, width=8, pat_len=2, pat_mosi=[0x5A, 0x5A, 0, 0],
                 mask_mosi=[0xFF, 0xFF, 0, 0])
    await trig.block(bus, [([(0x5A, 1), (0x5A, 2), (0x5A, 3)], []),
                           ([(0x11, 0), (0x5A, 0), (0x5A, 0), (0x5A, 0), (0x5A, 0)], [])])
    # a sequence split by a release does not hit; a partial word does not move the history
    bus = BusCfg(enable=1, width=8, pat_len=3, pat_mosi=[0x01, 0x02, 0x03, 0],
                 mask_mosi=[0xFF, 0xFF, 0xFF, 0])
    await trig.block(bus, [([(0x01, 0), (0x02, 0)], []), ([(0x03, 0)], []),
                           ([(0x01, 0), (0x02, 0)], [(1, 1), (0, 0)]), ([(0x03, 0)], []),
                           ([(0x01, 0), (0x02, 0), (0x03, 0)], [])])
    # mask and pattern bits above the width are never compared
    bus = BusCfg(enable=1, width=5, pat_len=1, pat_mosi=[0xFFE5, 0, 0, 0],
                 mask_mosi=[0xFFFF, 0, 0, 0], pat_miso=[0x8000, 0, 0, 0],
                 mask_miso=[0xF000, 0, 0, 0])
    await trig.block(bus, [([(0x05, 0x1F), (0x04, 0), (0x05, 0)], [])])
    pred, hits = await trig.finish(lambda filter_len: 1 + filter_len)
    assert hits > 40
    recs = [SpiRecord.unpack(r) for r in pred.sessions[0].expected]
    assert any(r.trigger for r in recs) and not any(r.trigger and r.line == 1 for r in recs), \
        "trigger bit only in the first record (MOSI) of a word"
    for name in ("cp_pattern_len_1_4", "cp_pattern_overlap", "cp_pattern_across_cs",
                 "cp_pattern_mask_above_width", "cp_trigger_first_record",
                 "cp_s2_trig_latency"):
        trig.bench.cover(name)


@cocotb.test()
async def test_nth_partial(dut):
    """The n-th word of a transfer (n = 1, 2, 255; the n-th one partial does
    not fire) and partial-word triggers after 1..W-1 bits, in every mode;
    patterns with the line filter at 2 (latency 1 + L from the synchronized
    edge). Cover points: cp_nth_word, cp_partial_trigger,
    cp_s2_trig_latency (n-th and partial)."""
    trig = Trig(dut, "spi-trig-nth-partial")
    rng = trig.rng
    await trig.start()
    for mode in range(4):
        width = (4, 8, 13, 16)[mode]
        for n in (1, 2):
            bus = BusCfg(enable=1, mode=mode, width=width, trig_word_n=n,
                         lsb_first=mode & 1)
            transfers = [([trig.rand_word(width) for _ in range(k)], []) for k in (1, 2, 3)]
            # the n-th word partial: no trigger
            transfers.append(([trig.rand_word(width) for _ in range(n - 1)],
                              [(1, 0)] * (width - 1)))
            await trig.block(bus, transfers)
        bus = BusCfg(enable=1, mode=mode, width=width, trig_partial_en=1, cs_pol=mode >> 1)
        transfers = [([trig.rand_word(width) for _ in range(rng.randint(0, 2))],
                      [(rng.randrange(2), rng.randrange(2))] * k) for k in range(1, width)]
        await trig.block(bus, transfers)
    bus = BusCfg(enable=1, width=4, trig_word_n=255)
    await trig.block(bus, [([trig.rand_word(4) for _ in range(256)], []),
                           ([trig.rand_word(4) for _ in range(254)], [])])
    # filter length 2: every latency is 1 + 2 clocks from the synchronized edge
    for mode in range(4):
        bus = BusCfg(enable=1, mode=mode, width=8, filter_len=2, pat_len=2,
                     pat_mosi=[0xA5, 0x3C, 0, 0], mask_mosi=[0xFF, 0xFF, 0, 0],
                     trig_partial_en=1)
        await trig.block(bus, pattern_transfers(trig, bus, 4, seq_prob=0.8) +
                         [([trig.rand_word(8)], [(1, 1)] * 3)], half=60)
    await trig.finish(lambda filter_len: 1 + filter_len)
    for name in ("cp_nth_word", "cp_partial_trigger", "cp_s2_trig_latency"):
        trig.bench.cover(name)
