"""Target S1 (doc/odeon_spi.rst sections 8 and 11): SCLK at one quarter of
clk_i (12.5 MHz, 40 ns phases) with the filter off, 2,000 random transfers
per mode with the clock-to-data skew at both ends of its legal range in
every transfer: one data line at d = -18 ns, the other at d = +38 ns
(chosen at random per transfer); random sub-cycle phase, widths, bit
orders, CS polarities, CS setup, hold and inactive times at or above their
limits, and lengths of 1 to 2 x width + 2 bits (partial words included).
The bit errors between what was sent and the records in memory are counted
and must be zero; memory and trig_o also equal the model, and sigrok-cli
agrees on the full words. Variant ``modes23_small`` runs at PRE_DEPTH 4,
BURST_LEN 2, MAX_OUTSTANDING 1. Variant ``filter2``: the reduced limit at
filter length 2 (8.33 MHz, 60 ns phases, d = -38 ns and +58 ns), 250
transfers per mode, then a probe beyond the limit (not a target).
"""
BUILD = {
    "toplevel": "tb_odeon_spi",
    "sources": ["rtl/spi/odeon_spi.f", "tests/spi/spi_cfg_flat.sv", "tests/spi/tb_odeon_spi.sv"],
    "timeout_s": 900,
    # modes 2 and 3 run at a small legal parameter set: the capture path
    # then carries the 4,000 transfers in two-beat bursts, one at a time
    "variants": [{"name": "modes01"},
                 {"name": "modes23_small", "parameters": {
                     "PRE_DEPTH": 4, "BURST_LEN": 2, "MAX_OUTSTANDING": 1, "AW_ID": 5,
                     "AW_CACHE": 2, "AW_PROT": 2}},
                 {"name": "filter2"}],
}

import os

import cocotb
from cocotb.triggers import ClockCycles

from spi_bench import BusCfg, GlbCfg, SpiBench, SpiRecord, split_words, word_value
from model.spi_model import CS, SCLK

VARIANT = os.environ.get("OT_TEST_VARIANT", "modes01")
RING = GlbCfg(ring_base=0x3000_0000, ring_size=1 << 21, pre_depth=32, flush_timeout=20)
T_NS, M_NS = 20, 2


def skew_limits(filter_len):
    """Spec 8: H = max(2, L + 1) T; d from -(H - T - m) to H - m."""
    half = max(2, filter_len + 1) * T_NS
    return half, -(half - T_NS - M_NS), half - M_NS


def bit_errors_of(records, sent_words):
    """(MOSI bit errors, MISO bit errors, words missing, words extra) of the
    records in memory (two per word, MOSI first) against what was sent."""
    recs = [SpiRecord.unpack(r) for r in records]
    got = [(recs[i].data, recs[i + 1].data, recs[i].count + 1)
           for i in range(0, len(recs) - 1, 2)]
    err_mosi = err_miso = missing = 0
    for i, (wm, ws, bits, _width) in enumerate(sent_words):
        if i >= len(got):
            missing += 1
            err_mosi += bits
            err_miso += bits
            continue
        gm, gs, gbits = got[i]
        err_mosi += bin(gm ^ wm).count("1") + abs(gbits - bits)
        err_miso += bin(gs ^ ws).count("1") + abs(gbits - bits)
    return err_mosi, err_miso, missing, max(0, len(got) - len(sent_words))


async def session(bench, glb, blocks, filter_len, half, skews, block_len, swap=True):
    """One capture: per block a random setting, block_len transfers with
    the data lines at the skews given (MOSI, MISO; with swap, swapped at
    random per transfer). Returns (sent words, their modes, transfers per mode,
    sigrok settings)."""
    dut, rng = bench.dut, bench.rng
    bench.clear_memory(glb.ring_base, 1 << 20)
    await bench.apply(BusCfg(enable=1), glb)
    await ClockCycles(dut.clk_i, 4)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 6)
    sent_words, word_modes, per_mode, settings = [], [], {}, []
    cs_min = max(T_NS, filter_len * T_NS) + M_NS
    for index, mode in enumerate(blocks):
        width = rng.randint(4, 16)
        lsb, cs_pol = rng.randrange(2), rng.randrange(2)
        bus = BusCfg(enable=1, mode=mode, width=width, lsb_first=lsb, cs_pol=cs_pol,
                     filter_len=filter_len, trig_word_n=1 if index == 0 else 0)
        await bench.apply(bus, glb)
        await ClockCycles(dut.clk_i, 3)
        wave = bench.wave(20)
        wave.set(wave.t, CS, 1 - cs_pol)
        wave.set(wave.t + half, SCLK, (mode >> 1) & 1)
        wave.idle(2 * half + 60)
        await bench.play(wave)
        t_from = int(bench.now_ns() * 1000)
        wave = bench.wave(20)
        for k in range(block_len):
            # the capture's first transfer holds a full word: it fires the
            # trigger before anything is left to the pre-trigger ring
            nbits = rng.randint(width if index == 0 and k == 0 else 1, 2 * width + 2)
            bm = [rng.randrange(2) for _ in range(nbits)]
            bs = [rng.randrange(2) for _ in range(nbits)]
            wave.idle(rng.randrange(T_NS))
            # one data line at each end of the skew range
            d_mosi, d_miso = skews[::-1] if swap and rng.randrange(2) else skews
            # CS setup, hold and inactive time at least T + m (and L T + m)
            wave.transfer(mode, cs_pol, bm, bs, half, d_mosi, d_miso,
                          setup=rng.randint(cs_min, cs_min + half),
                          hold=rng.randint(cs_min, cs_min + half),
                          gap=rng.randint(cs_min, cs_min + 2 * half))
            for wm, ws in zip(split_words(bm, width), split_words(bs, width)):
                sent_words.append((word_value(wm, lsb, width), word_value(ws, lsb, width),
                                   len(wm), width))
                word_modes.append(mode)
            per_mode[mode] = per_mode.get(mode, 0) + 1
        await bench.play(wave)
        await ClockCycles(dut.clk_i, 4)
        settings.append((mode, width, lsb, cs_pol, t_from, int(bench.now_ns() * 1000)))
    await ClockCycles(dut.clk_i, 40)
    await bench.disarm_and_drain()
    return sent_words, word_modes, per_mode, settings


def check_model(bench, index, glb, records, settings):
    """Memory, trig_o and the AXI checker against the model; sigrok-cli's
    full words against memory."""
    pred = bench.predict()
    sess = pred.sessions[index]
    bench.check_session(sess, glb)
    bench.check_trig(pred)
    bench.check_axi()
    arm = sess.arm_cycle
    bench.sigrok_check(records, settings,
                       lambda ts: (bench.edge_ps(ts + arm + 2) - 10_000) / 1000, per_window=True)


async def run_s1(dut, modes, filter_len, per_mode, block_len, probe=False):
    bench = SpiBench(dut, f"spi-s1-{VARIANT}")
    rng = bench.rng
    half, d_lo, d_hi = skew_limits(filter_len)
    await bench.start()
    blocks = [mode for mode in modes for _ in range(per_mode // block_len)]
    rng.shuffle(blocks)
    sent, word_modes, transfers, settings = await session(bench, RING, blocks, filter_len,
                                                          half, (d_lo, d_hi), block_len)
    records = bench.memory_records(RING.ring_base, RING.ring_size, int(dut.wr_ptr_o.value),
                                   int(dut.wrap_o.value))
    for mode in sorted(transfers):
        words = [w for w, m in zip(sent, word_modes) if m == mode]
        index = [i for i, m in enumerate(word_modes) if m == mode]
        recs = [r for i in index for r in records[2 * i:2 * i + 2]]
        e_mosi, e_miso, _, _ = bit_errors_of(recs, words)
        bench.log.info("S1 mode %d: %d transfers, %d words, %d bits (MOSI and MISO): "
                       "%d bit errors (d %d ns on one line, %+d ns on the other, %d ns "
                       "phases, filter %d)",
                       mode, transfers[mode], len(words), sum(2 * w[2] for w in words),
                       e_mosi + e_miso, d_lo, d_hi, half, filter_len)
    e_mosi, e_miso, missing, extra = bit_errors_of(records, sent)
    bench.log.info("S1 %s: %d transfers, %d words, %d bits (MOSI and MISO): %d bit errors, "
                   "%d words missing, %d extra", VARIANT, sum(transfers.values()), len(sent),
                   sum(2 * w[2] for w in sent), e_mosi + e_miso, missing, extra)
    check_model(bench, 0, RING, records, settings)
    assert e_mosi + e_miso == 0 and missing == 0 and extra == 0, \
        f"{e_mosi + e_miso} bit errors, {missing} missing and {extra} extra words"
    bench.cover("cp_s1_rate_skew")
    if probe:
        # Beyond the limit (a bench self-check: the count must see errors),
        # mode 0, filter off: MOSI changes 16 ns after the sampling edge (d =
        # -24 ns), MISO 2 ns after it (d = +42 ns). Words still complete on
        # their edge count and the design still follows its cycle rules.
        glb = GlbCfg(ring_base=0x3800_0000, ring_size=1 << 21, pre_depth=32,
                     flush_timeout=20)
        sent, _, transfers, settings = await session(bench, glb, [0, 0], 0, 40, (-24, 42), 100,
                                                swap=False)
        records = bench.memory_records(glb.ring_base, glb.ring_size, int(dut.wr_ptr_o.value),
                                       int(dut.wrap_o.value))
        e_mosi, e_miso, missing, extra = bit_errors_of(records, sent)
        bits = sum(w[2] for w in sent)
        bench.log.info("beyond the limit, 12.5 MHz, 200 transfers: %d of %d bits wrong at "
                       "d = -24 ns, %d of %d at d = +42 ns, %d words missing, %d extra",
                       e_mosi, bits, e_miso, bits, missing, extra)
        check_model(bench, 1, glb, records, [])
        assert missing == 0 and extra == 0, "words lost or added beyond the skew limit"
        assert e_mosi > 0 and e_miso > 0, \
            "bench: no bit errors beyond the skew limit, so the error count cannot see any"


@cocotb.test()
async def test_s1(dut):
    """S1 per mode (variants modes01, modes23_small: two modes each, one mode per
    block of 200 transfers, blocks shuffled): 2,000 transfers per mode, each
    with one data line at d = -18 ns and the other at +38 ns, 12.5 MHz,
    filter off; zero bit errors. Variant filter2: the reduced limit at
    filter length 2, 250 transfers per mode, then a probe beyond the limit
    at the filter off. Cover point: cp_s1_rate_skew."""
    if VARIANT == "filter2":
        await run_s1(dut, range(4), 2, 250, 50, probe=True)
    else:
        modes = [int(c) for c in VARIANT.split("_")[0][len("modes"):]]
        await run_s1(dut, modes, 0, 2000, 200)
