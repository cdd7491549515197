"""Unit test of os_decoder against the model (doc/odeon_spi.rst 4.1, 4.2,
4.4 to 4.6; ports of section 12): every output compared in every cycle
(ts_o, count_o, sof_o and stray_o in every cycle with full_o or partial_o,
the only cycles the spec defines them in), and every word checked against
the spec directly: its bit indices, count, timestamp and valid flag.

cfg_i is the active, clamped bus copy: the bench drives legal values only,
the clamp of a raw code (section 2.1) where a test names one, and changes
it only at the decoder's idle point (section 2.2): change_i in a cycle with
idle_o, the new copy on cfg_i from the next cycle (the filters' hold of
that section is outside the unit). ts_i behaves as the controller's
time base: +1 per cycle, 0 in the cycle after arm_start_i, with jumps where
a test sets it.
"""
BUILD = {
    "toplevel": "tb_os_decoder",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/spi/os_pkg.sv", "rtl/spi/os_decoder.sv",
                "tests/spi/tb_os_decoder.sv"],
    "timeout_s": 300,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.spi_unit_model import (DEC_EVERY_CYCLE, DEC_WORD_DONE, STRAY_MAX, TS_MASK, BusCfg,
                                  DecoderUnit, arm_window, clamp, pack_bus_cfg,
                                  stale_by_timestamp, ts_correction)

MAX_REPORTED = 8
# tests/spi/tb_os_decoder.sv: out_o holds the unit's outputs from bit 0 up.
OUT_FIELDS = (("idle_o", 1), ("bit_o", 1), ("idx_o", 4), ("word_clr_o", 1), ("xfer_clr_o", 1),
              ("full_o", 1), ("partial_o", 1), ("stale_o", 1), ("wnum_o", 8),
              ("word_valid_o", 1), ("ts_o", 40), ("count_o", 4), ("sof_o", 1), ("stray_o", 1),
              ("stray_edge_o", 1), ("stray_cnt_o", 16))
OUT_POS = []
_lsb = 0
for _name, _width in OUT_FIELDS:
    OUT_POS.append((_name, _lsb, (1 << _width) - 1))
    _lsb += _width
OUT_W = _lsb
assert sorted(n for n, _ in OUT_FIELDS) == sorted(DEC_EVERY_CYCLE + DEC_WORD_DONE)


def bus(**fields):
    """A clamped bus copy, enabled unless told otherwise."""
    fields.setdefault("enable", 1)
    return clamp(BusCfg(**fields))


def transfer(cfg, bits, half=1, setup=1, hold=1, gap=2, tail=2):
    """(sclk, cs) per cycle of one transfer under cfg, from the SPI mode's
    definition (CPOL the idle level, CPHA 0: sample on the first edge of a
    clock pulse, 1: on the second): ``gap`` idle cycles, chip select active
    ``setup`` cycles before the first edge, ``bits`` clock pulses of two
    phases of ``half`` cycles each (back at the idle level), ``hold`` cycles,
    then the release and ``tail`` idle cycles. Returns the cycles, the
    positions of the sampling edges and of the release."""
    cpol, cpha = cfg.mode >> 1, cfg.mode & 1
    act, inact = cfg.cs_pol, 1 - cfg.cs_pol
    seq = [(cpol, inact)] * gap + [(cpol, act)] * setup
    samp = []
    level = cpol
    for _ in range(bits):
        for edge in range(2):
            level ^= 1
            if edge == cpha:
                samp.append(len(seq))
            seq += [(level, act)] * half
    seq += [(cpol, act)] * hold
    release = len(seq)
    seq += [(cpol, inact)] * tail
    return seq, samp, release


def idle_lines(cfg, cycles):
    return [(cfg.mode >> 1, 1 - cfg.cs_pol)] * cycles


def expected_idx(width, lsb_first, count):
    """Spec 4.3: bit k of a word at index k (LSB first) or W - 1 - k."""
    return [k if lsb_first else width - 1 - k for k in range(count)]


class DecBench:
    """Drives os_decoder cycle by cycle, runs the model beside it, compares
    every output and keeps the DUT's values per cycle for the tests' own
    checks."""

    def __init__(self, dut, seed_name):
        self.dut = dut
        self.rng = random.Random(seed_name)
        self.model = DecoderUnit()
        self.cfg = clamp(BusCfg())      # reset value of the shadow's active copy
        self.pending = None
        self.ts = 0
        self.hist = []
        self.mismatches = []
        assert len(dut.out_o) == OUT_W, "harness output width"
        self.lines = (0, 1)
        self._packed = None

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self._drive(1, 1, 0, 0, 0)
        cocotb.start_soon(Clock(dut.clk_i, 20, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        # compared from here on, reset still held for two cycles
        for _ in range(2):
            await self.step(1, 1, rst_n=0)

    def _drive(self, sclk, cs, change, arm, rst_n):
        dut = self.dut
        # a copy is never changed once it is the active one
        if self.cfg is not self._packed:
            dut.cfg_i.value = pack_bus_cfg(self.cfg)
            self._packed = self.cfg
        dut.ctl_i.value = sclk | (cs << 1) | (change << 2) | (arm << 3)
        dut.ts_i.value = self.ts
        dut.rst_ni.value = rst_n

    def apply(self, cfg):
        """Hands a new active copy to the bench: it loads at the first idle
        cycle (change_i), as the shadow's changing adoption does; an equal
        copy is an unchanged adoption and reaches the decoder not at all."""
        if pack_bus_cfg(cfg) != pack_bus_cfg(self.cfg):
            self.pending = cfg.copy()
        else:
            self.pending = None

    async def step(self, sclk, cs, arm=0, rst_n=1, ts=None):
        if ts is not None:
            self.ts = ts & TS_MASK
        if not rst_n:
            # the shadow and the controller are in reset too
            self.cfg = clamp(BusCfg())
            self.pending = None
            self.ts = 0
            arm = 0
        idle = self.model.idle(sclk, cs, self.cfg, rst_n)
        change = int(self.pending is not None and bool(idle))
        self._drive(sclk, cs, change, arm, rst_n)
        await ReadOnly()
        exp = self.model.step(sclk, cs, self.cfg, change, self.ts, arm, rst_n)
        word = int(self.dut.out_o.value)
        got = {name: (word >> lsb) & mask for name, lsb, mask in OUT_POS}
        n = len(self.hist)
        names = DEC_EVERY_CYCLE + (DEC_WORD_DONE if exp["done"] else ())
        for name in names:
            if got[name] != exp[name] and len(self.mismatches) < 1000:
                self.mismatches.append(
                    f"cycle {n}: {name} RTL {got[name]:#x} model {exp[name]:#x} (sclk {sclk} "
                    f"cs {cs} change {change} arm {arm} rst_n {rst_n} ts {self.ts:#x} mode "
                    f"{self.cfg.mode} cs_pol {self.cfg.cs_pol} lsb {self.cfg.lsb_first} width "
                    f"{self.cfg.width} L {self.cfg.filter_len} enable {self.cfg.enable}; "
                    f"model state {exp['state']} k {exp['k']})")
        got.update(sclk=sclk, cs=cs, change=change, arm=arm, rst_n=rst_n, ts_i=self.ts,
                   cfg=self.cfg, exp=exp)
        self.hist.append(got)
        if change:
            self.cfg, self.pending = self.pending, None
        self.ts = 0 if arm else (self.ts + 1) & TS_MASK
        self.lines = (sclk, cs)
        await FallingEdge(self.dut.clk_i)
        return got

    async def play(self, seq, arms=(), ts_at=None):
        """Plays (sclk, cs) cycles; arms: positions in seq with arm_start_i;
        ts_at: {position: ts value}. Returns the cycle number of seq[0]."""
        base = len(self.hist)
        arms = set(arms)
        ts_at = ts_at or {}
        for pos, (sclk, cs) in enumerate(seq):
            await self.step(sclk, cs, arm=int(pos in arms), ts=ts_at.get(pos))
        return base

    async def hold(self, cycles):
        await self.play([self.lines] * cycles)

    async def settle(self, cfg, cycles=3):
        """Applies cfg, lets it load, and moves the lines to its idle levels
        (which may be a stray edge, or a steady line turning active)."""
        self.apply(cfg)
        await self.hold(2)
        assert self.pending is None, "no idle cycle for the change"
        await self.play(idle_lines(cfg, cycles))

    async def reset(self, cycles):
        for _ in range(cycles):
            await self.step(*self.lines, rst_n=0)

    def words(self, start=0, end=None):
        """The DUT's words from its outputs: every cycle with full_o or
        partial_o, with the indices of its bits (bit_o cycles since the last
        word_clr_o) and the cycle of its first bit."""
        out, idxs, first = [], [], None
        for n in range(start, len(self.hist) if end is None else end):
            h = self.hist[n]
            if not h["rst_n"]:
                idxs, first = [], None
                continue
            if h["bit_o"]:
                if not idxs:
                    first = n
                idxs.append(h["idx_o"])
            if h["full_o"] or h["partial_o"]:
                out.append(dict(h, cycle=n, idxs=list(idxs), first=first))
            if h["word_clr_o"]:
                idxs, first = [], None
        return out

    def correction(self, n):
        """C of cycle n from the active copies of cycles n and n - 1 (spec
        4.4; in reset the copy is the reset value, filter_len 0)."""
        before = self.hist[n - 1]["cfg"].filter_len if n > 0 else 0
        return ts_correction(self.hist[n]["cfg"].filter_len, before)

    def spec_checks(self):
        """Every word against the spec directly (4.3, 4.4, 4.6)."""
        for w in self.words():
            cfg = w["cfg"]
            where = f"word done in cycle {w['cycle']} (width {cfg.width}, lsb {cfg.lsb_first})"
            assert w["idxs"], f"{where}: no bit"
            assert not (w["full_o"] and w["partial_o"]), f"{where}: full and partial"
            if w["full_o"]:
                assert len(w["idxs"]) == cfg.width, f"{where}: {len(w['idxs'])} bits in a full word"
            else:
                assert len(w["idxs"]) < cfg.width, f"{where}: partial word of {len(w['idxs'])} bits"
            assert w["idxs"] == expected_idx(cfg.width, cfg.lsb_first, len(w["idxs"])), \
                f"{where}: idx_o {w['idxs']}"
            assert w["count_o"] == len(w["idxs"]) - 1, f"{where}: count_o {w['count_o']}"
            first = self.hist[w["first"]]
            c_lat = self.correction(w["first"])
            want_ts = (first["ts_i"] - c_lat) & TS_MASK
            assert w["ts_o"] == want_ts, \
                f"{where}: ts_o {w['ts_o']:#x}, ts_i {first['ts_i']:#x} at its first bit - {c_lat}"
            assert w["word_valid_o"] == 1 - w["stale_o"], f"{where}: word_valid_o"
            assert w["sof_o"] == int(w["wnum_o"] == 0), f"{where}: sof_o with wnum_o {w['wnum_o']}"

    def finish(self):
        self.spec_checks()
        if self.mismatches:
            shown = "\n".join(self.mismatches[:MAX_REPORTED])
            raise AssertionError(f"{len(self.mismatches)} mismatches against the model, first:\n"
                                 f"{shown}")
        self.dut._log.info("%d cycles compared, %d words", len(self.hist), len(self.words()))


async def new_bench(dut, seed_name):
    bench = DecBench(dut, seed_name)
    await bench.start()
    return bench


# ---------------------------------------------------------------- directed
@cocotb.test()
async def test_decoder_modes_widths(dut):
    """cp_mode_0_3, cp_width_4_16, cp_msb_lsb, cp_cs_pol: every mode, both
    chip-select polarities, both bit orders and every width 4..16, with the
    clamps of codes 0..3 and 17..31 (driven as their clamped values): a
    transfer of two full words and a partial one per setting."""
    bench = await new_bench(dut, "spi-decoder-modes-widths")
    settings = [(mode, pol, lsb, width) for mode in range(4) for pol in (0, 1)
                for lsb in (0, 1) for width in range(4, 17)]
    settings += [(code % 4, (code >> 2) & 1, (code >> 3) & 1, code)
                 for code in list(range(4)) + list(range(17, 32))]
    for mode, pol, lsb, code in settings:
        cfg = bus(mode=mode, cs_pol=pol, lsb_first=lsb, width=code)
        await bench.settle(cfg)
        width = cfg.width
        assert width == min(max(code, 4), 16)
        part = bench.rng.randint(1, width - 1)
        seq, samp, release = transfer(cfg, 2 * width + part, half=bench.rng.randint(1, 2),
                                      setup=bench.rng.randint(1, 2))
        base = await bench.play(seq)
        words = bench.words(base)
        assert [(w["full_o"], w["partial_o"]) for w in words] == [(1, 0), (1, 0), (0, 1)], \
            f"mode {mode} width {width}: words {[(w['cycle'], w['idxs']) for w in words]}"
        assert [w["cycle"] - base for w in words] == [samp[width - 1], samp[2 * width - 1],
                                                        release]
        assert [w["sof_o"] for w in words] == [1, 0, 0]
        assert [w["wnum_o"] for w in words] == [0, 1, 2]
        bits = [n - base for n in range(base, base + len(seq)) if bench.hist[n]["bit_o"]]
        assert bits == samp, f"mode {mode}: bits in {bits}, sampling edges at {samp}"
    bench.finish()


@cocotb.test()
async def test_decoder_cs_active_at_enable(dut):
    """cp_cs_active_at_enable, cp_cs_pol_change_steady: chip select already
    active when the decoder is enabled, and a polarity change on a steady
    line, start nothing; the next release and assertion start a transfer.
    The clock edges meanwhile are outside a transfer, so they are stray
    (spec 4.5): none while disabled, every one once enabled (stray_edge_o,
    stray_cnt_o), and the next transfer's first word carries the flag."""
    bench = await new_bench(dut, "spi-decoder-cs-active")
    for mode in range(4):
        for pol in (0, 1):
            on = bus(mode=mode, cs_pol=pol, width=6)
            off = on.copy()
            off.enable = 0
            await bench.settle(off)
            # disabled: chip select active, clock running: nothing, no stray edge
            cpol = mode >> 1
            base = await bench.play([(cpol ^ (n & 1), pol) for n in range(12)])
            bench.apply(on)
            base = await bench.play([(cpol ^ (n & 1), pol) for n in range(24)])
            for h in bench.hist[base - 12:]:
                assert not (h["bit_o"] or h["full_o"] or h["partial_o"]), \
                    "transfer with chip select active at enable"
                assert h["idle_o"] == 1
            for h in bench.hist[base - 12:base + 1]:
                assert not h["stray_edge_o"], "stray edge while disabled"
            assert bench.cfg.enable == 1
            # release and assert again: decoded, the first word flagged
            seq, samp, release = transfer(on, 6, gap=2, setup=1)
            active = base
            base = await bench.play(seq)
            # enabled from the second of the 24 cycles: a clock edge in each
            # of them, every one stray and counted
            for n in range(active + 1, active + 24):
                h = bench.hist[n]
                assert h["cfg"].enable == 1 and h["stray_edge_o"] == 1, \
                    f"cycle {n}: edge with chip select active and no transfer not stray"
                assert bench.hist[n + 1]["stray_cnt_o"] == min(h["stray_cnt_o"] + 1, STRAY_MAX)
            words = bench.words(base)
            assert len(words) == 1 and words[0]["full_o"] and words[0]["sof_o"]
            assert words[0]["stray_o"] == 1, "stray edges with chip select active not flagged"
    # polarity change on a steady line
    for pol in (0, 1):
        cfg = bus(mode=0, cs_pol=pol, width=4)
        await bench.settle(cfg)
        other = cfg.copy()
        other.cs_pol = 1 - pol
        bench.apply(other)
        # the line stays at the old inactive level, now the active one
        base = await bench.play([(n & 1, 1 - pol) for n in range(20)])
        for h in bench.hist[base:]:
            assert not (h["bit_o"] or h["full_o"] or h["partial_o"]), \
                "a polarity change on a steady line started a transfer"
        assert bench.cfg.cs_pol == 1 - pol
        # under the new polarity the line is active with no transfer: every edge stray
        for n in range(base, base + 20):
            h = bench.hist[n]
            if h["cfg"].cs_pol == 1 - pol:
                assert h["stray_edge_o"] == int(h["sclk"] != bench.hist[n - 1]["sclk"]), \
                    f"cycle {n}: stray_edge_o {h['stray_edge_o']} after the polarity change"
        assert sum(bench.hist[n]["stray_edge_o"] for n in range(base, base + 20)) >= 18
        seq, samp, release = transfer(other, 4, gap=3)
        base = await bench.play(seq)
        words = bench.words(base)
        assert len(words) == 1 and words[0]["stray_o"] == 1
    bench.finish()


@cocotb.test()
async def test_decoder_start_release_edges(dut):
    """cp_edge_in_start_cycle, cp_edge_in_release_cycle, cp_partial_word,
    cp_release_no_bits: a sampling edge in the assertion cycle is decoded;
    any edge in the release cycle is stray; partial words of 1..W-1 bits at
    widths 4, 8, 13, 16 in both bit orders; a release right after a full word
    gives no partial word; a release in the cycle of a word's last sampling
    edge leaves a partial word of W - 1 bits."""
    bench = await new_bench(dut, "spi-decoder-start-release")
    # sampling edge in the start cycle, every mode
    for mode in range(4):
        cfg = bus(mode=mode, width=4)
        await bench.settle(cfg)
        cpol, cpha = mode >> 1, mode & 1
        lead = []
        if cpha:
            # the clock left at its non-idle level while chip select is
            # inactive (a stray edge), so the edge that returns it, in the
            # assertion cycle, is a sampling edge
            lead = [(1 - cpol, 1)] * 3
        seq = lead + [(cpol if cpha else 1 - cpol, 0)]
        level = seq[-1][0]
        # four clock pulses in all, ending at the idle level
        for _ in range(7 if cpha == 0 else 6):
            level ^= 1
            seq.append((level, 0))
        seq += [(cpol, 0)] * 2 + [(cpol, 1)] * 3
        base = await bench.play(seq)
        start = base + len(lead)
        assert bench.hist[start]["bit_o"] == 1, f"mode {mode}: start-cycle edge not decoded"
        words = bench.words(base)
        assert len(words) == 1 and words[0]["full_o"] and words[0]["first"] == start
    # any edge in the release cycle is stray: not a bit, counted
    for mode in range(4):
        for extra in (0, 1):
            cfg = bus(mode=mode, width=5)
            await bench.settle(cfg)
            seq, samp, release = transfer(cfg, 5 + extra, half=2, hold=0)
            # an edge in the release cycle, in either direction
            sclk = seq[release - 1][0] ^ 1
            seq[release] = (sclk, seq[release][1])
            base = await bench.play(seq)
            h = bench.hist[base + release]
            assert h["bit_o"] == 0 and h["stray_edge_o"] == 1, f"mode {mode}: release cycle"
            assert bench.hist[base + release + 1]["stray_cnt_o"] == h["stray_cnt_o"] + 1 or \
                h["stray_cnt_o"] == STRAY_MAX
            assert h["partial_o"] == extra
    # partial words and releases right after a full word
    for width in (4, 8, 13, 16):
        for lsb in (0, 1):
            for mode in (0, 3):
                cfg = bus(mode=mode, lsb_first=lsb, width=width)
                await bench.settle(cfg)
                for bits in range(1, width + 1):
                    seq, samp, release = transfer(cfg, width + bits, hold=0,
                                                  half=1 + (bits & 1))
                    base = await bench.play(seq)
                    words = bench.words(base)
                    if bits == width:
                        assert [w["full_o"] for w in words] == [1, 1], "partial after a full word"
                        assert bench.hist[base + release]["partial_o"] == 0
                    else:
                        assert [w["partial_o"] for w in words] == [0, 1]
                        assert words[1]["cycle"] == base + release
                        assert words[1]["count_o"] == bits - 1
                        assert words[1]["sof_o"] == 0 and words[1]["wnum_o"] == 1
    # release in the cycle of the last sampling edge: that edge is stray
    for mode in (1, 3):
        cfg = bus(mode=mode, width=6)
        await bench.settle(cfg)
        seq, samp, release = transfer(cfg, 6, hold=0)
        seq[samp[-1]] = (seq[samp[-1]][0], 1 - cfg.cs_pol)
        base = await bench.play(seq)
        words = bench.words(base)
        assert len(words) == 1 and words[0]["partial_o"] and words[0]["count_o"] == 4
        assert words[0]["cycle"] == base + samp[-1]
    bench.finish()


@cocotb.test()
async def test_decoder_long_transfer(dut):
    """cp_long_transfer: 260 words of 4 bits at the fastest clock in one
    transfer and a partial word: wnum_o counts full words and saturates at
    255, sof_o only on the first word; the next transfer starts at 0."""
    bench = await new_bench(dut, "spi-decoder-long")
    for mode in (0, 2):
        cfg = bus(mode=mode, width=4)
        await bench.settle(cfg)
        seq, samp, release = transfer(cfg, 260 * 4 + 2)
        base = await bench.play(seq)
        words = bench.words(base)
        assert len(words) == 261
        assert [w["wnum_o"] for w in words] == [min(i, 255) for i in range(261)]
        assert [w["sof_o"] for w in words] == [1] + [0] * 260
        assert words[-1]["partial_o"] == 1 and words[-1]["count_o"] == 1
        assert bench.hist[base + release]["wnum_o"] == 255
        assert bench.hist[base + release + 1]["wnum_o"] == 0
        seq, samp, release = transfer(cfg, 4)
        base = await bench.play(seq)
        words = bench.words(base)
        assert [(w["wnum_o"], w["sof_o"]) for w in words] == [(0, 1)]
    bench.finish()


@cocotb.test()
async def test_decoder_stray(dut):
    """cp_stray_count, cp_stray_flag: no count while disabled; 65,540 stray
    edges with chip select inactive saturate the count at 65,535; an arm
    clears the count and the pending flag, and a stray edge in the arm cycle
    is neither counted nor flagged (spec 4.5); the stray flag is on the
    first word of the next transfer only, a partial or stale first word
    included, and stray edges in a release cycle flag the next transfer."""
    bench = await new_bench(dut, "spi-decoder-stray")
    cfg = bus(mode=0, width=4)
    off = cfg.copy()
    off.enable = 0
    await bench.settle(off)
    await bench.play([(n & 1, 1) for n in range(40)])
    assert bench.hist[-1]["stray_cnt_o"] == 0, "stray edges counted while disabled"
    await bench.settle(cfg)
    first = bench.hist[-1]["stray_cnt_o"]
    await bench.play([((n + 1) & 1, 1) for n in range(65540)])
    cnts = [h["stray_cnt_o"] for h in bench.hist[-65541:]]
    assert cnts[-1] == STRAY_MAX, f"stray count {cnts[-1]} after 65,540 edges"
    assert cnts[1] == first and cnts[2] == min(first + 1, STRAY_MAX)
    # arm clears, an edge in the arm cycle is not counted
    await bench.play([(0, 1), (1, 1), (1, 1), (0, 1), (0, 1)], arms=[1])
    cnts = [h["stray_cnt_o"] for h in bench.hist[-5:]]
    assert cnts == [STRAY_MAX, STRAY_MAX, 0, 0, 1], f"stray count around the arm: {cnts}"
    # flag on the next transfer's first word only
    seq, samp, release = transfer(cfg, 12, gap=4)
    base = await bench.play(seq)
    assert [w["stray_o"] for w in bench.words(base)] == [1, 0, 0]
    seq, samp, release = transfer(cfg, 8, gap=4)
    base = await bench.play(seq)
    assert [w["stray_o"] for w in bench.words(base)] == [0, 0], "flag without stray edges"
    # edges in the release cycle, a partial first word carries the flag
    seq, samp, release = transfer(cfg, 4, hold=0, tail=6)
    seq[release] = (1, seq[release][1])
    base = await bench.play(seq)
    seq, samp, release = transfer(cfg, 2, tail=4)
    base = await bench.play(seq)
    words = bench.words(base)
    assert [(w["partial_o"], w["stray_o"]) for w in words] == [(1, 1)]
    seq, samp, release = transfer(cfg, 4)
    base = await bench.play(seq)
    assert [w["stray_o"] for w in bench.words(base)] == [0]
    # an arm clears the pending flag (spec 4.5): stray edges before it do
    # not flag the next first word, here a stale one
    await bench.play([(1, 1), (0, 1), (0, 1)])
    seq, samp, release = transfer(cfg, 8, gap=3)
    base = await bench.play(seq, arms=[samp[0] - 1])
    words = bench.words(base)
    assert [(w["stale_o"], w["stray_o"]) for w in words] == [(1, 0), (0, 0)]
    # a stale first word consumes the flag like any other word: in mode 1 a
    # stray edge in the cycle after the arm, then chip select asserted with
    # a sampling edge in the start cycle, the first bit inside the window
    # (C = 2), a second word, the release
    cfg1 = bus(mode=1, width=4)
    await bench.settle(cfg1)
    await bench.play([(1, 1), (0, 1), (0, 1)])
    seq = [(0, 1), (1, 1), (0, 0)] + [(1, 0), (0, 0)] * 7 + [(0, 0), (0, 1), (0, 1)]
    base = await bench.play(seq, arms=[0])
    words = bench.words(base)
    assert [(w["first"] - base, w["stale_o"], w["stray_o"]) for w in words] == \
        [(2, 1, 1), (10, 0, 0)], [(w["first"] - base, w["stale_o"], w["stray_o"])
                                  for w in words]
    seq, samp, release = transfer(cfg1, 4)
    base = await bench.play(seq)
    assert [w["stray_o"] for w in bench.words(base)] == [0]
    bench.finish()


@cocotb.test()
async def test_decoder_stray_cs_active_idle(dut):
    """cp_stray_cs_active_idle (spec 4.5): clock edges while chip select is
    active and no transfer runs (active at enable, held active through a
    reset, active after a polarity change on a steady line), in every mode:
    each edge is a stray edge (stray_edge_o in exactly the cycles with an
    sclk edge, no bit, idle_o throughout), stray_cnt_o grows by one per edge
    (an arm among them restarts it: 0 at the end of the arm cycle, an edge in
    that cycle not counted), and only the next transfer's first word carries
    stray_o, when an edge came after the last arm cycle (the arm clears the
    pending flag too). The stretch is entered and left with no other sclk
    edge and after a transfer that took any earlier flag, so the flag comes
    from these edges alone."""
    bench = await new_bench(dut, "spi-decoder-stray-cs-active-idle")
    rng = bench.rng
    for case in range(18):
        mode = case % 4
        how = ("enable", "reset", "polarity")[case % 3]
        pol = rng.randrange(2)
        cpol = mode >> 1
        cfg = bus(mode=mode, cs_pol=pol, width=rng.randint(4, 8))
        await bench.settle(cfg)
        # a clean transfer first: it takes any stray flag still pending
        seq, _, _ = transfer(cfg, cfg.width)
        await bench.play(seq)
        if how == "enable":
            off = cfg.copy()
            off.enable = 0
            await bench.settle(off)
            await bench.play([(cpol, pol)] * 3)
            bench.apply(cfg)
            await bench.hold(2)
            active = cfg
        elif how == "reset":
            # chip select asserted (a transfer starts), then a reset: the
            # shadow and the decoder restart disabled with the line active
            await bench.play([(cpol, pol)] * 3)
            await bench.reset(rng.randint(1, 3))
            bench.apply(cfg)
            await bench.hold(2)
            active = cfg
        else:
            active = cfg.copy()
            active.cs_pol = 1 - pol
            bench.apply(active)
            await bench.hold(2)
        assert bench.pending is None and pack_bus_cfg(bench.cfg) == pack_bus_cfg(active)
        act = active.cs_pol
        assert bench.lines == (cpol, act), f"case {case}: lines {bench.lines}"
        level, seq = cpol, []
        for _ in range(2 * rng.randint(1, 6)):
            seq += [(level, act)] * rng.randint(1, 3)
            level ^= 1
        seq += [(level, act)] * 2
        arm_pos = rng.randrange(len(seq)) if case % 2 else None
        start = await bench.play(seq, arms=[] if arm_pos is None else [arm_pos])
        # released with the clock at its idle level: no edge; then two transfers
        await bench.play([(cpol, 1 - act)] * 3)
        seq1, _, _ = transfer(active, 2 * active.width, gap=2)
        first = await bench.play(seq1)
        seq2, _, _ = transfer(active, active.width, gap=2)
        second = await bench.play(seq2)
        where = f"case {case} ({how}, mode {mode}, cs_pol {act})"
        count = bench.hist[start]["stray_cnt_o"]
        edges = flagging = 0
        for n in range(start, start + len(seq)):
            h = bench.hist[n]
            edge = int(h["sclk"] != bench.hist[n - 1]["sclk"])
            edges += edge
            assert h["stray_edge_o"] == edge, \
                f"{where}, cycle {n}: stray_edge_o {h['stray_edge_o']}, sclk edge {edge}"
            assert h["bit_o"] == 0 and h["idle_o"] == 1, f"{where}, cycle {n}: not idle"
            count = 0 if h["arm"] else min(count + edge, STRAY_MAX)
            # edges after the last arm cycle flag the next first word
            flagging = 0 if h["arm"] else flagging + edge
        assert edges >= 2
        end = bench.hist[start + len(seq)]["stray_cnt_o"]
        assert end == count, f"{where}: stray_cnt_o {end} after the edges, spec {count}"
        for n in range(start + len(seq), second + len(seq2)):
            assert bench.hist[n]["stray_edge_o"] == 0, f"{where}, cycle {n}: stray edge"
        words = bench.words(first)
        assert [(w["full_o"], w["sof_o"], w["stray_o"]) for w in words] == \
            [(1, 1, int(flagging > 0)), (1, 0, 0), (1, 1, 0)], \
            f"{where}: words {[(w['full_o'], w['sof_o'], w['stray_o']) for w in words]}"
    bench.finish()


@cocotb.test()
async def test_decoder_change(dut):
    """A changing adoption (change_i, in an idle cycle only) clears the word
    state: word_clr_o and xfer_clr_o in its cycle, no bit count or word
    number left; the new settings decode from the next cycle; a setting
    applied during a transfer waits for the release; a change while
    disabled with the lines moving."""
    bench = await new_bench(dut, "spi-decoder-change")
    cfg = bus(mode=0, width=8)
    await bench.settle(cfg)
    for n in range(30):
        new = bus(mode=bench.rng.randrange(4), cs_pol=bench.cfg.cs_pol,
                  lsb_first=bench.rng.randrange(2), width=bench.rng.randint(4, 16),
                  filter_len=bench.rng.randrange(16), pat_len=bench.rng.randrange(5),
                  trig_word_n=bench.rng.randrange(256))
        seq, samp, release = transfer(bench.cfg, bench.cfg.width + 3, tail=1)
        # applied at the first sampling edge: it must wait for the release
        base = len(bench.hist)
        for pos, lines in enumerate(seq):
            if pos == samp[0]:
                bench.apply(new)
            await bench.step(*lines)
        if pack_bus_cfg(new) == pack_bus_cfg(cfg):
            continue
        await bench.hold(2)
        changes = [n for n in range(base, len(bench.hist)) if bench.hist[n]["change"]]
        # the first cycle after the release is the first idle one
        assert changes == [base + release + 1], f"change in {changes}, release {base + release}"
        h = bench.hist[changes[0]]
        assert h["word_clr_o"] == 1 and h["xfer_clr_o"] == 1 and h["idle_o"] == 1
        after = bench.hist[changes[0] + 1]
        assert after["wnum_o"] == 0 and pack_bus_cfg(after["cfg"]) == pack_bus_cfg(new)
        cfg = new
        # the lines to the new idle levels, then a transfer under the new setting
        await bench.play(idle_lines(new, 2))
        seq, samp, release = transfer(new, new.width + 1, setup=0, gap=1)
        base = await bench.play(seq)
        words = bench.words(base)
        assert [w["full_o"] for w in words] == [1, 0]
        assert words[0]["cycle"] == base + samp[new.width - 1]
    # changes while disabled, with the lines moving, and back
    off = bench.cfg.copy()
    off.enable = 0
    bench.apply(off)
    await bench.hold(2)
    assert bench.cfg.enable == 0
    for n in range(200):
        if n % 20 == 5:
            other = off.copy()
            other.mode = bench.rng.randrange(4)
            other.filter_len = bench.rng.randrange(16)
            bench.apply(other)
        await bench.step(bench.rng.randrange(2), bench.rng.randrange(2))
    assert all(not h["bit_o"] and not h["stray_edge_o"] for h in bench.hist[-200:])
    assert all(h["idle_o"] for h in bench.hist[-200:])
    assert sum(h["change"] for h in bench.hist[-200:]) >= 5
    bench.finish()


@cocotb.test()
async def test_decoder_timestamp(dut):
    """cp_ts_first_edge: ts_o of every word is ts_i in the cycle of its first
    bit minus C = 2 + filter_len, modulo 2^40, at filter lengths 0, 1, 7, 15,
    every mode, full and partial words, the time base wrapping inside a word
    and the subtraction wrapping below 0."""
    bench = await new_bench(dut, "spi-decoder-timestamp")
    for filter_len in (0, 1, 7, 15):
        for mode in range(4):
            cfg = bus(mode=mode, width=5, filter_len=filter_len)
            await bench.settle(cfg)
            c_lat = arm_window(filter_len)
            for start_ts in (0, 1, c_lat - 1, c_lat, TS_MASK - 3, TS_MASK,
                             bench.rng.getrandbits(40)):
                seq, samp, release = transfer(cfg, 5 + 3, half=2, gap=2)
                base = await bench.play(seq, ts_at={samp[0]: start_ts})
                words = bench.words(base)
                assert len(words) == 2
                assert words[0]["ts_o"] == (start_ts - c_lat) & TS_MASK
                second = bench.hist[words[1]["first"]]["ts_i"]
                assert second == (start_ts + samp[5] - samp[0]) & TS_MASK
                assert words[1]["ts_o"] == (second - c_lat) & TS_MASK
    bench.finish()


@cocotb.test()
async def test_decoder_arm_window(dut):
    """cp_arm_window_filter, cp_word_across_arm: at filter lengths 0 and 15,
    an arm at every offset from C + 3 cycles before a word's first bit to
    after its end: the word is stale (stale_o, no word_valid_o) exactly when
    the window (the arm cycle and the C cycles after it) meets one of its
    cycles from the first bit to the word-done cycle; a stale word still
    counts (wnum_o, sof_o of the next word); its timestamp wraps below 0 in
    the new time base."""
    bench = await new_bench(dut, "spi-decoder-arm-window")
    for filter_len in (0, 15):
        c_lat = arm_window(filter_len)
        for mode in (0, 1):
            for partial in (0, 1):
                cfg = bus(mode=mode, width=4, filter_len=filter_len)
                await bench.settle(cfg)
                bits = 4 + (2 if partial else 4)
                for offset in range(-(c_lat + 3), 12):
                    seq, samp, release = transfer(cfg, bits, half=1, gap=c_lat + 4)
                    arm_pos = samp[4] + offset
                    base = await bench.play(seq, arms=[arm_pos])
                    words = bench.words(base)
                    assert len(words) == 2
                    second = words[1]
                    first_pos, done_pos = second["first"] - base, second["cycle"] - base
                    stale = int(arm_pos <= done_pos and arm_pos + c_lat >= first_pos)
                    assert second["stale_o"] == stale and second["word_valid_o"] == 1 - stale, \
                        (f"L {filter_len} arm at {arm_pos - first_pos:+d} from the first bit, "
                         f"word {first_pos}..{done_pos}: stale_o {second['stale_o']}")
                    first0, done0 = words[0]["first"] - base, words[0]["cycle"] - base
                    assert words[0]["stale_o"] == int(arm_pos <= done0 and
                                                      arm_pos + c_lat >= first0)
                    assert second["wnum_o"] == 1 and second["sof_o"] == 0
                    if 1 <= first_pos - arm_pos <= c_lat:
                        assert second["ts_o"] == (first_pos - arm_pos - 1 - c_lat) & TS_MASK
    bench.finish()


@cocotb.test()
async def test_decoder_arm_filter_change(dut):
    """cp_arm_filter_change (spec 4.4, 2.2): filter_len grown (1 -> 15,
    0 -> 15) and shrunk (15 -> 0, 15 -> 1) by a changing adoption from two
    cycles before to two cycles after an arm, with a word's first bit at
    every offset from two cycles before the arm to C + 3 after it: ts_o is
    ts_i of the first-bit cycle minus the C of that same cycle (2 plus the
    shorter of its length and the previous cycle's), and the word
    is stale (no word_valid_o) exactly when that timestamp is before the arm
    (negative in the new time base) or an arm came during the word, which
    is also the word-level rule of spec 4.4 (an arm in first - C .. done).
    The sweep includes words on which the C of the arm cycle and the C of
    the first-bit cycle give different answers, both ways."""
    bench = await new_bench(dut, "spi-decoder-arm-filter-change")
    arm_at = 24
    disagree = {"grow": 0, "shrink": 0}
    words_checked = 0
    for len_before, len_after in ((1, 15), (0, 15), (15, 0), (15, 1)):
        cfg_before = bus(mode=0, width=4, filter_len=len_before)
        cfg_after = bus(mode=0, width=4, filter_len=len_after)
        for change_at in range(arm_at - 2, arm_at + 3):
            for offset in range(-2, arm_window(max(len_before, len_after)) + 4):
                await bench.settle(cfg_before, cycles=1)
                seq, samp, release = transfer(cfg_before, 4, half=1, setup=1,
                                              gap=arm_at + offset - 1)
                assert samp[0] == arm_at + offset
                base = len(bench.hist)
                for pos, lines in enumerate(seq):
                    if pos == change_at:
                        bench.apply(cfg_after)
                    await bench.step(*lines, arm=int(pos == arm_at))
                await bench.hold(2)
                assert bench.pending is None and \
                    pack_bus_cfg(bench.cfg) == pack_bus_cfg(cfg_after)
                words = bench.words(base)
                assert len(words) == 1 and words[0]["full_o"]
                word = words[0]
                first, done, arm = word["first"], word["cycle"], base + arm_at
                assert first == base + samp[0]
                c_first = bench.correction(first)
                c_arm = bench.correction(arm)
                arms = [n for n, h in enumerate(bench.hist) if h["arm"] and h["rst_n"]]
                where = (f"L {len_before} -> {len_after}, change at {change_at - arm_at:+d}, "
                         f"first bit at {first - arm:+d} from the arm (C {c_first})")
                if first > arm:
                    ts_rel = first - arm - 1 - c_first
                    assert word["ts_o"] == ts_rel & TS_MASK, f"{where}: ts_o {word['ts_o']:#x}"
                    want = int(ts_rel < 0)
                    if (first - arm - 1 < c_arm) != want:
                        disagree["grow" if c_first > c_arm else "shrink"] += 1
                else:
                    want = 1        # the arm came during the word
                assert want == stale_by_timestamp(first, done, c_first, arms), where
                assert word["stale_o"] == want and word["word_valid_o"] == 1 - want, \
                    f"{where}: stale_o {word['stale_o']}, by its timestamp {want}"
                words_checked += 1
    dut._log.info("%d words across an arm with a filter change; the C of the arm cycle "
                  "would decide otherwise on %s", words_checked, disagree)
    assert disagree["grow"] > 0 and disagree["shrink"] > 0, disagree
    bench.finish()


@cocotb.test()
async def test_decoder_ts_order_growth(dut):
    """cp_ts_order_len_growth (spec 4.4, its table): filter_len grown from 1
    to 15 by a changing adoption in cycle X - 1, and chip select asserted
    with the first sampling edge in cycle X (CPHA 0: modes 0 and 2, both
    polarities), 1 to 11 idle cycles after the release of a transfer of a
    full word and a one-bit partial word under length 1. Every output
    against the model; read from the spec directly: the word's first bit is
    in X, ts_o is ts_i of X minus C = 2 + min(15, 1), the timestamps of
    consecutive words never decrease, and the cases include ones in which a
    correction with the new length alone (C = 17) would put the word before
    the previous one."""
    bench = await new_bench(dut, "spi-decoder-ts-order-growth")
    len_short, len_long = 1, 15
    critical = 0
    for mode in (0, 2):
        for cs_pol in (0, 1):
            short = bus(mode=mode, cs_pol=cs_pol, width=4, filter_len=len_short)
            long = bus(mode=mode, cs_pol=cs_pol, width=4, filter_len=len_long)
            for idle_cycles in (1, 2, 5, 11):
                where = f"mode {mode}, cs_pol {cs_pol}, {idle_cycles} idle cycles"
                await bench.settle(short)
                # the release cycle and idle_cycles - 1 more, then X - 1
                seq, samp, release = transfer(short, 5, tail=idle_cycles)
                base = await bench.play(seq)
                bench.apply(long)
                await bench.step(*idle_lines(long, 1)[0])
                grow, grow_samp, _ = transfer(long, 4, setup=0, gap=0)
                assert grow_samp[0] == 0 and grow[0][1] == cs_pol
                x = await bench.play(grow)
                assert bench.hist[x - 1]["change"] == 1 and bench.hist[x - 1]["idle_o"] == 1, \
                    f"{where}: no change in X - 1"
                assert bench.hist[x - 1]["cfg"].filter_len == len_short and \
                    bench.hist[x]["cfg"].filter_len == len_long, f"{where}: lengths"
                words = bench.words(base)
                assert [(w["full_o"], w["partial_o"]) for w in words] == \
                    [(1, 0), (0, 1), (1, 0)], f"{where}: words {words}"
                prev, word = words[1], words[2]
                assert word["first"] == x, f"{where}: first bit in {word['first']}, X {x}"
                c_lat = ts_correction(len_long, len_short)
                assert c_lat == 2 + len_short
                ts_x = bench.hist[x]["ts_i"]
                assert word["ts_o"] == (ts_x - c_lat) & TS_MASK, \
                    f"{where}: ts_o {word['ts_o']:#x}, ts_i {ts_x:#x} in X"
                stamps = [w["ts_o"] for w in words]
                assert stamps == sorted(stamps), f"{where}: timestamps {stamps}"
                critical += int(ts_x - arm_window(len_long) < prev["ts_o"])
    dut._log.info("%d cases in which the correction with the new length alone would put the "
                  "word before the previous one", critical)
    assert critical >= 4, f"only {critical} order-critical cases"
    bench.finish()


@cocotb.test()
async def test_decoder_reset_in_operation(dut):
    """cp_reset_in_operation: reset for 1 to 3 cycles in the middle of a
    transfer of three words, after stray edges and an arm, in every mode and
    both polarities: every output shows the reset state while it is held; the lines stay as they were (chip select
    active), so after the re-enable no transfer starts until a release and a
    new assertion."""
    bench = await new_bench(dut, "spi-decoder-reset")
    for n in range(12):
        cfg = bus(mode=n % 4, cs_pol=(n >> 2) & 1, width=bench.rng.randint(4, 16),
                  filter_len=bench.rng.randrange(16))
        await bench.settle(cfg)
        await bench.play([(k & 1, 1 - cfg.cs_pol) for k in range(bench.rng.randint(1, 9))])
        await bench.play(idle_lines(cfg, 2))
        seq, samp, release = transfer(cfg, 3 * cfg.width, half=bench.rng.randint(1, 2))
        cut = bench.rng.randint(samp[0], release - 1)
        await bench.play(seq[:cut], arms=[bench.rng.randrange(cut)])
        length = 1 + n % 3
        base = len(bench.hist)
        await bench.reset(length)
        for h in bench.hist[base:]:
            assert (h["stray_cnt_o"], h["wnum_o"], h["bit_o"], h["full_o"], h["partial_o"],
                    h["stale_o"]) == (0, 0, 0, 0, 0, 0), "not in reset state during reset"
        # lines keep going while the decoder is off, then enabled again
        base = await bench.play(seq[cut:cut + 4])
        await bench.settle(cfg, cycles=0)
        if bench.lines[1] == cfg.cs_pol:
            base = await bench.play([(bench.lines[0] ^ (k & 1), cfg.cs_pol) for k in range(8)])
            assert not any(h["bit_o"] for h in bench.hist[base:]), "transfer without an assertion"
        await bench.play(idle_lines(cfg, 3))
        seq, samp, release = transfer(cfg, cfg.width)
        base = await bench.play(seq)
        words = bench.words(base)
        assert len(words) == 1 and words[0]["sof_o"] and words[0]["wnum_o"] == 0
    bench.finish()


# ------------------------------------------------------------------ random
def random_cfg(rng, enable_p=0.9):
    raw = BusCfg(enable=int(rng.random() < enable_p), mode=rng.randrange(4),
                 cs_pol=rng.randrange(2), lsb_first=rng.randrange(2), width=rng.randrange(32),
                 filter_len=rng.choice([0, 0, 1, 2, 15, rng.randrange(16)]),
                 rec_lines=rng.randrange(4), pat_len=rng.randrange(8),
                 pat_mosi=[rng.getrandbits(16) for _ in range(4)],
                 mask_mosi=[rng.getrandbits(16) for _ in range(4)],
                 pat_miso=[rng.getrandbits(16) for _ in range(4)],
                 mask_miso=[rng.getrandbits(16) for _ in range(4)],
                 trig_partial_en=rng.randrange(2), trig_word_n=rng.randrange(256))
    return clamp(raw)


def random_segment(rng, cfg, lines):
    """A stretch of (sclk, cs) cycles: per-cycle random toggles (edges on
    consecutive cycles), a well-formed transfer, chip-select glitches or a
    stray burst."""
    kind = rng.random()
    sclk, cs = lines
    seq = []
    if kind < 0.3:
        p_sclk = rng.choice([0.1, 0.5, 0.9, 1.0])
        p_cs = rng.choice([0.0, 0.02, 0.1, 0.5])
        for _ in range(rng.randint(5, 80)):
            sclk ^= int(rng.random() < p_sclk)
            cs ^= int(rng.random() < p_cs)
            seq.append((sclk, cs))
    elif kind < 0.8:
        bits = rng.choice([rng.randint(1, 3 * cfg.width), cfg.width, 2 * cfg.width])
        seq, _, _ = transfer(cfg, bits, half=rng.choice([1, 1, 2, 3]), setup=rng.randint(0, 3),
                             hold=rng.randint(0, 3), gap=rng.randint(0, 4),
                             tail=rng.randint(0, 4))
    elif kind < 0.9:
        act = cfg.cs_pol
        for _ in range(rng.randint(1, 4)):
            seq += [(sclk, act)] * rng.randint(1, 3) + [(sclk, 1 - act)] * rng.randint(1, 3)
            sclk ^= rng.randrange(2)
    else:
        seq = [((sclk + n + 1) & 1, 1 - cfg.cs_pol) for n in range(rng.randint(1, 30))]
    return seq


async def random_run(dut, seed_name, cycles):
    bench = await new_bench(dut, seed_name)
    rng = bench.rng
    await bench.settle(random_cfg(rng, enable_p=1.0))
    while len(bench.hist) < cycles:
        if rng.random() < 0.15:
            bench.apply(random_cfg(rng))
        seq = random_segment(rng, bench.cfg, bench.lines)
        arms = [pos for pos in range(len(seq)) if rng.random() < 0.01]
        ts_at = {}
        if rng.random() < 0.05:
            ts_at[rng.randrange(len(seq))] = rng.choice([0, TS_MASK - rng.randrange(40),
                                                        rng.getrandbits(40)])
        await bench.play(seq, arms=arms, ts_at=ts_at)
        if rng.random() < 0.01:
            await bench.reset(rng.randint(1, 3))
    words = bench.words()
    dut._log.info("%d words: %d partial, %d stale, %d stray-flagged; %d stray edges, %d arms, "
                  "%d changes, %d reset cycles", len(words), sum(w["partial_o"] for w in words),
                  sum(w["stale_o"] for w in words), sum(w["stray_o"] for w in words),
                  sum(h["stray_edge_o"] for h in bench.hist), sum(h["arm"] for h in bench.hist),
                  sum(h["change"] for h in bench.hist),
                  sum(1 - h["rst_n"] for h in bench.hist))
    assert len(words) > cycles // 100 and any(w["stale_o"] for w in words)
    bench.finish()


@cocotb.test()
async def test_decoder_random_a(dut):
    """Random settings, lines, arms, time-base jumps and resets; seed
    spi-decoder-random-a."""
    await random_run(dut, "spi-decoder-random-a", 12000)


@cocotb.test()
async def test_decoder_random_b(dut):
    """As test_decoder_random_a on seed spi-decoder-random-b."""
    await random_run(dut, "spi-decoder-random-b", 12000)


@cocotb.test()
async def test_decoder_random_c(dut):
    """As test_decoder_random_a on seed spi-decoder-random-c."""
    await random_run(dut, "spi-decoder-random-c", 12000)
