"""Unit test of os_trig_match against the model (doc/odeon_spi.rst 5.1,
port list section 12): pattern lengths 0..4 (5..7 through the clamp of the
active copy), masks, patterns on MOSI, on MISO and on both, overlapping
occurrences, the history cleared by clear_i and by reset, partial words and
non-word cycles that never move the history, the n-th word (1, 2, 3, 255,
saturation of wnum, 0 off), the partial-word trigger, stale words that move
the history but never hit, trigger_o = hit_o & fire_i, random sequences and
noise on every input that only matters in a word-done cycle. hit_o and
trigger_o are compared in every cycle, reset in operation in every test.
The model's pattern hits are cross-checked against a second implementation
that keeps the words' match vectors.
"""
BUILD = {
    "toplevel": "tb_os_trig_match",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/spi/os_pkg.sv",
                "tests/spi/spi_cfg_flat.sv", "rtl/spi/os_trig_match.sv",
                "tests/spi/tb_os_trig_match.sv"],
    "timeout_s": 300,
}

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.spi_model import BusCfg, TrigMatch, clamp
from model.spi_unit_model2 import SeqOracle, random_bus, word_match

WNUM_MAX = 255


def bits(vector):
    return sum((b & 1) << i for i, b in enumerate(vector))


def vec(value):
    return [(value >> i) & 1 for i in range(4)]


class Bench:
    """Drives one cycle per ``step`` (inputs after the falling edge, outputs
    read before the next rising edge) and compares against TrigMatch. The
    stimulus keeps the decoder's word count (spec 4.2) to drive wnum_i."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = TrigMatch()
        self.oracle = SeqOracle()
        self.cfg = BusCfg()
        self.cycle = 0
        self.wnum = 0
        self.counts = collections.Counter()
        self.word_hits = []  # hit_o of each full word since the last mark

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive(0, 0, 0, 0, 0, [1] * 4, [1] * 4, 0)
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        await self.in_reset(2)

    def drive(self, clear, full, partial, stale, wnum, mm, sm, fire):
        dut = self.dut
        # the unit takes the active copy, which holds clamped values only
        dut.bus_cfg_i.value = clamp(self.cfg).flat()
        dut.clear_i.value = clear
        dut.full_i.value = full
        dut.partial_i.value = partial
        dut.stale_i.value = stale
        dut.wnum_i.value = wnum
        dut.mosi_match_i.value = bits(mm)
        dut.miso_match_i.value = bits(sm)
        dut.fire_i.value = fire

    def compare(self, want, label, inputs):
        hit = int(self.dut.hit_o.value)
        trigger = int(self.dut.trigger_o.value)
        for name, got, exp in (("hit_o", hit, want["hit"]), ("trigger_o", trigger,
                                                              want["trigger"])):
            assert got == exp, (f"cycle {self.cycle} ({label}): {name} {got}, model {exp}; "
                                f"inputs {inputs}, pat_len {clamp(self.cfg).pat_len}, "
                                f"word_n {self.cfg.trig_word_n}, "
                                f"partial_en {self.cfg.trig_partial_en}, prog {self.model.prog}")

    async def step(self, full=0, partial=0, clear=0, stale=None, wnum=None, mm=None, sm=None,
                   fire=None, label=""):
        """One cycle. Unset inputs are random where the spec makes them
        don't-cares (match vectors, stale, fire) and the decoder's count for
        wnum."""
        rng = self.rng
        done = full or partial
        mm = vec(rng.getrandbits(4)) if mm is None else mm
        sm = vec(rng.getrandbits(4)) if sm is None else sm
        stale = (rng.random() < 0.5 if not done else 0) if stale is None else stale
        stale = int(stale)
        wnum = self.wnum if wnum is None else wnum
        fire = rng.getrandbits(1) if fire is None else fire
        self.drive(clear, full, partial, stale, wnum, mm, sm, fire)
        await ReadOnly()
        active = clamp(self.cfg)
        dec = {"full": full, "partial": partial, "wnum": wnum, "word_stale": stale,
               "xfer_clr": clear}
        inputs = dict(dec, mosi_match=bits(mm), miso_match=bits(sm), fire=fire)
        want = self.model.step(active, dec, mm, sm, fire)
        pat = self.oracle.step(active.pat_len, full, clear,
                               [a & b for a, b in zip(mm, sm)])
        assert pat == want["pat_hit"], (
            f"cycle {self.cycle}: model pat_hit {want['pat_hit']}, second implementation {pat}")
        self.compare(want, label, inputs)
        for reason in ("pat_hit", "nth_hit", "part_hit"):
            if want[reason]:
                self.counts[reason + ("_stale" if stale else "")] += 1
        if want["hit"]:
            self.counts["hit"] += 1
            self.counts["trigger"] += want["trigger"]
        if full:
            self.word_hits.append(want["hit"])
        self.wnum = 0 if clear else min(self.wnum + 1, WNUM_MAX) if full else self.wnum
        self.cycle += 1
        await FallingEdge(self.dut.clk_i)
        return want

    async def idle(self, cycles=1):
        for _ in range(cycles):
            await self.step(label="between words")

    def element_word(self, i, lines=None):
        """(mosi, miso) of a word that matches element i on both lines
        (a line with mask 0 matches anything); bits not compared random."""
        cfg = clamp(self.cfg)
        below = (1 << cfg.width) - 1
        out = []
        for pat, mask in ((cfg.pat_mosi, cfg.mask_mosi), (cfg.pat_miso, cfg.mask_miso)):
            noise = self.rng.getrandbits(16)
            word = (pat[i] & mask[i]) | (noise & ~mask[i])
            out.append(word & below)
        return tuple(out)

    def mismatch_word(self, i, lines):
        """A word that fails element i in one compared bit."""
        cfg = clamp(self.cfg)
        mosi, miso = self.element_word(i, lines)
        below = (1 << cfg.width) - 1
        lane = self.rng.choice(["mosi", "miso"]) if lines == "both" else lines
        mask = (cfg.mask_mosi if lane == "mosi" else cfg.mask_miso)[i] & below
        assert mask, "mask has no compared bit below width"
        flip = 1 << self.rng.choice([b for b in range(16) if (mask >> b) & 1])
        return (mosi ^ flip, miso) if lane == "mosi" else (mosi, miso ^ flip)

    async def word(self, mosi, miso, stale=0, fire=None, gap=1, wnum=None, label="word"):
        """A full word, after ``gap`` cycles without one (words are done at
        least two cycles apart)."""
        await self.idle(gap)
        cfg = clamp(self.cfg)
        mm = word_match(mosi, cfg.pat_mosi, cfg.mask_mosi, cfg.width)
        sm = word_match(miso, cfg.pat_miso, cfg.mask_miso, cfg.width)
        return await self.step(full=1, stale=stale, mm=mm, sm=sm, fire=fire, wnum=wnum,
                               label=label)

    async def release(self, partial=0, stale=0, mm=None, sm=None, gap=1, fire=None):
        """Chip-select release: clear_i, with a partial word when bits were
        received (spec 4.2: partial = release & k != 0)."""
        await self.idle(gap)
        return await self.step(clear=1, partial=partial, stale=stale, mm=mm, sm=sm,
                               fire=fire, label="release")

    async def change(self, cfg):
        """A changing adoption (idle decoder): clear_i in that cycle, the new
        active copy from the next one."""
        await self.idle(1)
        await self.step(clear=1, label="changing adoption")
        self.cfg = cfg

    async def in_reset(self, cycles):
        """rst_ni low (asserted after a falling edge, asynchronously) with
        random inputs: outputs as a freshly reset matcher gives them."""
        rng = self.rng
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            fresh = TrigMatch()
            full = rng.getrandbits(1)
            partial = 0 if full else rng.getrandbits(1)
            mm, sm = vec(rng.getrandbits(4)), vec(rng.getrandbits(4))
            stale, fire, wnum = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(8)
            clear = rng.getrandbits(1)
            self.drive(clear, full, partial, stale, wnum, mm, sm, fire)
            await ReadOnly()
            dec = {"full": full, "partial": partial, "wnum": wnum, "word_stale": stale,
                   "xfer_clr": clear}
            self.compare(fresh.step(clamp(self.cfg), dec, mm, sm, fire), "in reset", dec)
            self.cycle += 1
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.oracle.reset()
        self.wnum = 0
        self.counts["reset"] += 1

    def take_hits(self):
        hits, self.word_hits = self.word_hits, []
        return hits


def pattern_cfg(rng, lp, lines, width=None):
    """A bus part with random patterns, masks with at least one compared bit
    below the width on the lines compared and 0 on the other line; bits at
    and above the width random (never compared)."""
    cfg = random_bus(rng)
    cfg.pat_len = lp
    cfg.width = rng.getrandbits(5) if width is None else width
    w = clamp(cfg).width
    for name, used in (("mask_mosi", lines in ("mosi", "both")),
                       ("mask_miso", lines in ("miso", "both"))):
        masks = []
        for _ in range(4):
            if used:
                masks.append(rng.getrandbits(16) | (1 << rng.randrange(w)))
            else:
                masks.append(0)
        setattr(cfg, name, masks)
    cfg.trig_word_n = 0
    cfg.trig_partial_en = 0
    return cfg


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_pattern_lengths(dut):
    """pat_len 0..7 (5..7 read as 4), on MOSI only, MISO only and both, with
    masks: the pattern, near misses in the last element, repeats, random
    element words. Cover points: cp_pattern_len_1_4."""
    bench = Bench(dut, "spi-trig-match-pattern-lengths")
    await bench.start()
    rng = bench.rng
    for lines in ("mosi", "miso", "both"):
        for raw_lp in range(8):
            await bench.change(pattern_cfg(rng, raw_lp, lines))
            lp = clamp(bench.cfg).pat_len
            assert lp == min(raw_lp, 4)
            before = bench.counts["pat_hit"]
            seq = list(range(lp))
            words = [bench.element_word(i, lines) for i in seq]
            words.append((rng.getrandbits(16), rng.getrandbits(16)))
            if lp:
                words += [bench.element_word(i, lines) for i in seq[:-1]]
                words.append(bench.mismatch_word(lp - 1, lines))
            words += [bench.element_word(i, lines) for i in seq + seq]
            for mosi, miso in words:
                await bench.word(mosi & 0xFFFF, miso & 0xFFFF, gap=rng.randint(1, 3))
            await bench.release(partial=rng.getrandbits(1))
            for _ in range(20):
                await bench.word(*bench.element_word(rng.randrange(4), lines),
                                 gap=rng.randint(1, 2))
            await bench.release()
            got = bench.counts["pat_hit"] - before
            if lp == 0:
                assert got == 0, f"pat_len 0: {got} pattern hits"
            else:
                assert got >= 3, f"{lines} pat_len {raw_lp}: only {got} pattern hits"
        # reset in operation in the middle of a pattern
        await bench.change(pattern_cfg(rng, 2, lines))
        await bench.word(*bench.element_word(0, lines))
        await bench.in_reset(2)
        await bench.word(*bench.element_word(1, lines))
        assert bench.take_hits()[-1] == 0, "history survived a reset"
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_pattern_len_1_4")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overlap(dut):
    """Overlapping occurrences (spec 5.1: pattern A A and words A A A hit on
    the second and third), A B A in A B A B A, A A A A in six A, A B after
    A A, on MOSI, MISO and both. Cover points: cp_pattern_overlap."""
    bench = Bench(dut, "spi-trig-match-overlap")
    await bench.start()
    rng = bench.rng
    for lines in ("mosi", "miso", "both"):
        for pattern, words, expect in (("AA", "AAA", [0, 1, 1]),
                                       ("ABA", "ABABA", [0, 0, 1, 0, 1]),
                                       ("AAAA", "AAAAAA", [0, 0, 0, 1, 1, 1]),
                                       ("AB", "AAB", [0, 0, 1]),
                                       ("ABAB", "ABABAB", [0, 0, 0, 1, 0, 1])):
            cfg = pattern_cfg(rng, len(pattern), lines, width=8)
            # A and B: two full-mask words that differ in every lane compared
            a_mosi, a_miso = rng.getrandbits(8), rng.getrandbits(8)
            value = {"A": (a_mosi, a_miso), "B": (a_mosi ^ 0x5A, a_miso ^ 0xA5)}
            for i, name in enumerate(pattern):
                cfg.pat_mosi[i], cfg.pat_miso[i] = value[name]
                cfg.mask_mosi[i] = 0xFF if lines in ("mosi", "both") else 0
                cfg.mask_miso[i] = 0xFF if lines in ("miso", "both") else 0
            await bench.change(cfg)
            bench.take_hits()
            for name in words:
                await bench.word(*value[name], gap=rng.randint(1, 3))
            got = bench.take_hits()
            assert got == expect, f"{lines} pattern {pattern}, words {words}: hits {got}"
            await bench.release()
    await bench.in_reset(3)
    for name in "AAA":
        await bench.word(*value[name])
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_pattern_overlap")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_history_clear(dut):
    """The history clears at a release (with and without a partial word), at
    a changing adoption and at reset; a partial word (also one without a
    release, outside what the decoder gives) and cycles without a word never
    move it; a stale word moves it but does not hit. Cover points:
    cp_pattern_across_cs, cp_cs_glitch (history cleared)."""
    bench = Bench(dut, "spi-trig-match-history-clear")
    await bench.start()
    rng = bench.rng
    cfg = pattern_cfg(rng, 2, "both", width=12)
    for i in range(2):
        cfg.mask_mosi[i] = cfg.mask_miso[i] = 0xFFF
    cfg.pat_mosi[0], cfg.pat_miso[0] = 0x123, 0x456
    cfg.pat_mosi[1], cfg.pat_miso[1] = 0x789, 0xABC
    a, b = (0x123, 0x456), (0x789, 0xABC)
    match_all = [1, 1, 1, 1]
    await bench.change(cfg)

    async def case(name, body, expect):
        bench.take_hits()
        await body()
        got = bench.take_hits()
        assert got == expect, f"{name}: hits {got}, expected {expect}"
        await bench.release()

    async def plain():
        await bench.word(*a)
        await bench.word(*b)

    async def across_release():
        await bench.word(*a)
        await bench.release()
        await bench.word(*b)

    async def across_partial_release():
        await bench.word(*a)
        await bench.release(partial=1, mm=match_all, sm=match_all)
        await bench.word(*b)

    async def across_change():
        await bench.word(*a)
        await bench.release()
        await bench.change(bench.cfg.copy())
        await bench.word(*b)

    async def partial_in_between():
        # partial_i without clear_i: the partial word must not enter the history
        await bench.word(*a)
        await bench.idle(1)
        await bench.step(partial=1, mm=match_all, sm=match_all, label="partial, no clear")
        await bench.word(*b)

    async def partial_as_first():
        await bench.step(partial=1, mm=match_all, sm=match_all, label="partial, no clear")
        await bench.word(*b)
        await bench.word(*a)
        await bench.word(*b)

    async def no_word_cycles():
        # match vectors of all ones in cycles without a word: nothing moves
        await bench.word(*a)
        for _ in range(4):
            await bench.step(mm=match_all, sm=match_all, label="no word")
        await bench.word(*a)
        await bench.word(*b)

    async def stale_first():
        await bench.word(*a, stale=1)
        await bench.word(*b)

    async def stale_second():
        await bench.word(*a)
        await bench.word(*b, stale=1)
        await bench.word(*a)
        await bench.word(*b)

    async def across_reset():
        await bench.word(*a)
        await bench.in_reset(2)
        await bench.word(*b)

    for name, body, expect in (("a b", plain, [0, 1]),
                               ("a | b", across_release, [0, 0]),
                               ("a partial| b", across_partial_release, [0, 0]),
                               ("a | change b", across_change, [0, 0]),
                               ("a partial b", partial_in_between, [0, 1]),
                               ("partial b a b", partial_as_first, [0, 0, 1]),
                               ("a - a b", no_word_cycles, [0, 0, 1]),
                               ("stale a, b", stale_first, [0, 1]),
                               ("a, stale b, a b", stale_second, [0, 0, 0, 1]),
                               ("a reset b", across_reset, [0, 0])):
        await case(name, body, expect)
    assert bench.counts["pat_hit_stale"] >= 1
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_pattern_across_cs")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_nth_word(dut):
    """trig_word_n 1, 2, 3 and 255 hit on that full word only (wnum
    saturates at 255, so never again in a long transfer); 0 is off even at
    wnum 255; a partial word at that position, a stale n-th word and a word
    before a release do not hit; reset restarts the count. Cover points:
    cp_nth_word."""
    bench = Bench(dut, "spi-trig-match-nth-word")
    await bench.start()
    rng = bench.rng
    for n in (1, 2, 3, 255, 0):
        cfg = pattern_cfg(rng, 0, "mosi")
        cfg.trig_word_n = n
        await bench.change(cfg)
        count = 300 if n in (0, 255) else 8
        bench.take_hits()
        for _ in range(count):
            await bench.word(rng.getrandbits(16), rng.getrandbits(16), gap=1)
        hits = bench.take_hits()
        want = [int(k == n - 1) for k in range(count)]
        assert hits == want, f"n {n}: hits at {[k for k, h in enumerate(hits) if h]}"
        await bench.release()
        if n == 0:
            continue
        # a partial word as the n-th word: no n-th hit
        for _ in range(n - 1):
            await bench.word(rng.getrandbits(16), rng.getrandbits(16))
        assert bench.wnum == n - 1
        want = await bench.release(partial=1)
        assert want["hit"] == 0
        # a stale n-th word: no hit, and none later in the transfer
        for k in range(n + 2):
            await bench.word(rng.getrandbits(16), rng.getrandbits(16), stale=int(k == n - 1))
        assert not any(bench.take_hits()), f"n {n}: stale n-th word hit"
        await bench.release()
    # wnum held at its saturated value with n = 255: no hit
    cfg = bench.cfg.copy()
    cfg.trig_word_n = 255
    await bench.change(cfg)
    for _ in range(4):
        await bench.word(0, 0, wnum=255)
    assert not any(bench.take_hits())
    await bench.release()
    # reset in operation restarts the count
    cfg = bench.cfg.copy()
    cfg.trig_word_n = 3
    await bench.change(cfg)
    await bench.word(0, 0)
    await bench.word(0, 0)
    await bench.in_reset(2)
    for _ in range(4):
        await bench.word(0, 0)
    assert bench.take_hits()[-4:] == [0, 0, 1, 0]
    assert bench.counts["nth_hit"] == 5 and bench.counts["nth_hit_stale"] == 4
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_nth_word")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_partial_trigger(dut):
    """A partial word hits with trig_partial_en and not without it, not when
    stale; full words never hit through it; a partial word with pattern
    vectors and at the n-th position hits only through trig_partial_en.
    trigger_o follows fire_i. Cover points: cp_partial_trigger."""
    bench = Bench(dut, "spi-trig-match-partial")
    await bench.start()
    rng = bench.rng
    ones = [1, 1, 1, 1]
    for enable in (0, 1, 0, 1):
        cfg = pattern_cfg(rng, 1, "mosi")
        cfg.trig_partial_en = enable
        cfg.trig_word_n = 1
        await bench.change(cfg)
        for stale in (0, 1):
            for fire in (0, 1):
                want = await bench.release(partial=1, stale=stale, mm=ones, sm=ones, fire=fire)
                assert want["part_hit"] == enable
                assert want["hit"] == (enable & (1 - stale))
                assert want["trigger"] == (enable & (1 - stale) & fire)
                # full words: pattern and n-th hits only, per the model
                await bench.word(*bench.element_word(0, "mosi"), fire=fire)
                await bench.word(*bench.mismatch_word(0, "mosi"), fire=fire)
                await bench.release()
        await bench.word(0, 0)
        await bench.in_reset(2)
    assert bench.counts["part_hit"] == 4 and bench.counts["part_hit_stale"] == 4
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_partial_trigger")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random(dut):
    """Random legal configurations (raw fields over their whole range,
    clamped), transfers of words drawn from the pattern elements and random
    words, random stale words, partial words at release, random fire_i,
    changing adoptions and resets in operation."""
    bench = Bench(dut, "spi-trig-match-random")
    await bench.start()
    rng = bench.rng
    for transfer in range(120):
        if transfer % 10 == 0:
            lines = rng.choice(["mosi", "miso", "both"])
            cfg = pattern_cfg(rng, rng.randrange(8), lines)
            cfg.trig_word_n = rng.choice([0, 0, 1, 2, 3, 5, rng.getrandbits(8)])
            cfg.trig_partial_en = rng.getrandbits(1)
            await bench.change(cfg)
        nxt = 0
        for _ in range(rng.randint(0, 12)):
            pick = rng.random()
            if pick < 0.4:
                # the next element of the pattern, so that sequences complete
                mosi, miso = bench.element_word(nxt, lines)
                nxt = (nxt + 1) % max(clamp(bench.cfg).pat_len, 1)
            elif pick < 0.6:
                mosi, miso = bench.element_word(rng.randrange(4), lines)
            elif pick < 0.8:
                mosi, miso = bench.mismatch_word(rng.randrange(4), lines)
            else:
                mosi, miso = rng.getrandbits(16), rng.getrandbits(16)
            await bench.word(mosi, miso, stale=int(rng.random() < 0.1), gap=rng.randint(1, 3))
        await bench.release(partial=int(rng.random() < 0.4), stale=int(rng.random() < 0.1),
                            gap=rng.randint(1, 3))
        if transfer in (37, 81):
            await bench.in_reset(rng.randint(1, 3))
    c = bench.counts
    assert c["pat_hit"] > 20 and c["nth_hit"] > 5 and c["part_hit"] > 5, dict(c)
    assert c["pat_hit_stale"] > 0 and c["trigger"] > 0 and c["trigger"] < c["hit"], dict(c)
    dut._log.info("%d cycles, counts %s", bench.cycle, dict(c))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_noise_and_bad_input(dut):
    """Inputs that must not matter: random match vectors, stale, wnum and
    fire in every cycle without a word; configuration fields the matcher
    does not use (width, mode, masks, patterns, ...) changed in every cycle;
    raw pat_len 5..7 through the clamp; wnum at any value in a word cycle;
    partial words with and without clear_i; resets in operation."""
    bench = Bench(dut, "spi-trig-match-noise")
    await bench.start()
    rng = bench.rng
    lines = "both"
    cfg = pattern_cfg(rng, 7, lines)
    cfg.trig_partial_en = 1
    await bench.change(cfg)
    for n in range(3000):
        # unused fields of the active copy change freely; the used ones stay
        noisy = random_bus(rng)
        for name in ("pat_len", "trig_word_n", "trig_partial_en"):
            setattr(noisy, name, getattr(bench.cfg, name))
        bench.cfg = noisy
        pick = rng.random()
        if pick < 0.55:
            await bench.step(wnum=rng.getrandbits(8), label="noise")
        elif pick < 0.85:
            # a full word from random vectors, wnum anything
            m = vec(rng.choice([0xF, 0xF, 0x7, 0x3, 0x1, rng.getrandbits(4)]))
            await bench.step(full=1, mm=m, sm=vec(0xF), stale=int(rng.random() < 0.1),
                             wnum=rng.choice([bench.wnum, rng.getrandbits(8)]),
                             label="word, random wnum")
        elif pick < 0.93:
            await bench.step(partial=1, clear=rng.getrandbits(1), stale=rng.getrandbits(1),
                             wnum=rng.getrandbits(8), label="partial")
        else:
            await bench.step(clear=1, label="clear")
        if pick >= 0.55:
            # words are done at most once every two cycles
            await bench.step(wnum=rng.getrandbits(8), label="noise")
        if n % 500 == 250:
            fresh = pattern_cfg(rng, rng.randrange(8), lines)
            fresh.trig_word_n = rng.getrandbits(8)
            fresh.trig_partial_en = rng.getrandbits(1)
            await bench.change(fresh)
        if n in (1000, 2200):
            await bench.in_reset(2)
    c = bench.counts
    assert c["pat_hit"] > 20 and c["nth_hit"] > 0 and c["part_hit"] > 20, dict(c)
    dut._log.info("%d cycles, counts %s", bench.cycle, dict(c))
