"""Unit test of os_lane against the model (doc/odeon_spi.rst 4.3; ports of
section 12): data_o and match_o compared in every cycle, under random bit,
index, line, clear, pattern and mask sequences, words as the decoder places
them (every width, both bit orders, full and partial, masks and patterns
with bits at and above the width) and reset in operation. Every completed
word is also checked against the spec directly: its value and its match
against each element from the bits sent.
"""
BUILD = {
    "toplevel": "os_lane",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/spi/os_pkg.sv", "rtl/spi/os_lane.sv"],
    "timeout_s": 300,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.spi_unit_model import PAT_WORDS, LaneUnit, pack_words

MAX_REPORTED = 8
ALL_MATCH = (1 << PAT_WORDS) - 1


class LaneBench:
    def __init__(self, dut, seed_name):
        self.dut = dut
        self.rng = random.Random(seed_name)
        self.model = LaneUnit()
        self.pat = [0] * PAT_WORDS
        self.mask = [0] * PAT_WORDS
        self.cycle = 0
        self.mismatches = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.set_pattern(self.pat, self.mask)
        for name in ("line_i", "bit_i", "idx_i", "clr_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, 20, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 2)
        await FallingEdge(dut.clk_i)
        for _ in range(2):
            await self.step(self.rng.randrange(2), 0, 0, 0, rst_n=0)

    def set_pattern(self, pat, mask):
        """Pattern words and masks from the next cycle on."""
        self.pat, self.mask = list(pat), list(mask)
        self.dut.pat_i.value = pack_words(self.pat)
        self.dut.mask_i.value = pack_words(self.mask)

    async def step(self, line, bit, idx, clr, rst_n=1):
        dut = self.dut
        dut.line_i.value = line
        dut.bit_i.value = bit
        dut.idx_i.value = idx
        dut.clr_i.value = clr
        dut.rst_ni.value = rst_n
        await ReadOnly()
        got = {"data_o": int(dut.data_o.value), "match_o": int(dut.match_o.value)}
        exp = self.model.step(line, self.pat, self.mask, bit, idx, clr, rst_n)
        for name in ("data_o", "match_o"):
            if got[name] != exp[name] and len(self.mismatches) < 1000:
                self.mismatches.append(
                    f"cycle {self.cycle}: {name} RTL {got[name]:#x} model {exp[name]:#x} "
                    f"(line {line} bit {bit} idx {idx} clr {clr} rst_n {rst_n} pat "
                    f"{[hex(p) for p in self.pat]} mask {[hex(m) for m in self.mask]})")
        self.cycle += 1
        await FallingEdge(dut.clk_i)
        return got

    def finish(self):
        if self.mismatches:
            shown = "\n".join(self.mismatches[:MAX_REPORTED])
            raise AssertionError(f"{len(self.mismatches)} mismatches against the model, first:\n"
                                 f"{shown}")
        self.dut._log.info("%d cycles compared", self.cycle)


def spec_match(value, received, pat, mask):
    """Spec 4.3 and 5.1 directly: element i matches when every received bit
    that its mask selects equals the pattern bit."""
    return sum(int((value ^ pat[i]) & mask[i] & received == 0) << i for i in range(PAT_WORDS))


def random_masks(rng):
    """Patterns and masks with bits at and above the width set at random."""
    kind = rng.random()
    pat = [rng.getrandbits(16) for _ in range(PAT_WORDS)]
    if kind < 0.2:
        mask = [0xFFFF] * PAT_WORDS
    elif kind < 0.3:
        mask = [0] * PAT_WORDS
    elif kind < 0.4:
        mask = [1 << rng.randrange(16) for _ in range(PAT_WORDS)]
    else:
        mask = [rng.getrandbits(16) for _ in range(PAT_WORDS)]
    return pat, mask


def word_for(rng, width, pat, mask):
    """A word value that matches a chosen element, misses it in one compared
    bit, or is random."""
    full = (1 << width) - 1
    j = rng.randrange(PAT_WORDS)
    kind = rng.random()
    value = rng.getrandbits(16)
    if kind < 0.4:
        value = (pat[j] & mask[j]) | (value & ~mask[j])
    elif kind < 0.7:
        value = (pat[j] & mask[j]) | (value & ~mask[j])
        compared = [b for b in range(width) if (mask[j] >> b) & 1]
        if compared:
            value ^= 1 << rng.choice(compared)
    return value & full


async def send_word(bench, width, lsb_first, value, bits, gaps=True):
    """The bits of a word as the decoder gives them (spec 4.3: bit k at
    index k or W - 1 - k), with idle cycles between bits carrying random
    indices and lines; the last bit of a full word comes with the clear
    (word_clr = full), a partial word ends in a release cycle (clear, no
    bit). Checks the completed word against the spec."""
    rng = bench.rng
    received = 0
    got = None
    for k in range(bits):
        while gaps and rng.random() < 0.3:
            await bench.step(rng.randrange(2), 0, rng.randrange(16), 0)
        idx = k if lsb_first else width - 1 - k
        received |= 1 << idx
        last = k == width - 1
        got = await bench.step((value >> idx) & 1, 1, idx, int(last))
    if bits < width:
        if gaps:
            for _ in range(rng.randint(0, 2)):
                await bench.step(rng.randrange(2), 0, rng.randrange(16), 0)
        got = await bench.step(rng.randrange(2), 0, rng.randrange(16), 1)
    want_data = value & received
    want_match = spec_match(value, received, bench.pat, bench.mask)
    assert got["data_o"] == want_data, \
        f"cycle {bench.cycle - 1}: word {want_data:#x} of {bits} bits, data_o {got['data_o']:#x}"
    assert got["match_o"] == want_match, \
        f"cycle {bench.cycle - 1}: word {want_data:#x}, match_o {got['match_o']:#x}, " \
        f"spec {want_match:#x}"
    return got


@cocotb.test()
async def test_lane_random_ops(dut):
    """Per-cycle random line, bit, index and clear (clear with and without
    a bit), patterns and masks changing at any time, short resets; seed
    spi-lane-random-ops. Between two clears a bit never comes twice to one
    index, as from the decoder (k counts up from 0 within a word): the
    unit asserts that a bit's position is still clear. The order of the
    indices within a word is random."""
    bench = LaneBench(dut, "spi-lane-random-ops")
    await bench.start()
    rng = bench.rng
    free = list(range(16))
    while bench.cycle < 20000:
        p_bit = rng.choice([0.1, 0.5, 0.9, 1.0])
        p_clr = rng.choice([0.0, 0.05, 0.2, 0.5])
        for _ in range(rng.randint(10, 200)):
            if rng.random() < 0.02:
                bench.set_pattern(*random_masks(rng))
            bit = int(rng.random() < p_bit and bool(free))
            clr = int(rng.random() < p_clr or len(free) <= 1)
            idx = free.pop(rng.randrange(len(free))) if bit else rng.randrange(16)
            await bench.step(rng.randrange(2), bit, idx, clr)
            if clr:
                free = list(range(16))
        if rng.random() < 0.05:
            for _ in range(rng.randint(1, 3)):
                await bench.step(rng.randrange(2), rng.randrange(2), rng.randrange(16),
                                 rng.randrange(2), rst_n=0)
            free = list(range(16))
    bench.finish()


@cocotb.test()
async def test_lane_words(dut):
    """Words as the decoder places them: every width 4..16, MSB and LSB
    first, full words and partial words of 1..W-1 bits, values that match
    an element, miss it in one compared bit, or are random; patterns and
    masks (with bits at and above the width) changed between transfers;
    clears without bits (a changing adoption); seed spi-lane-words."""
    bench = LaneBench(dut, "spi-lane-words")
    await bench.start()
    rng = bench.rng
    for width in list(range(4, 17)) * 20:
        lsb_first = rng.randrange(2)
        bench.set_pattern(*random_masks(rng))
        await bench.step(rng.randrange(2), 0, rng.randrange(16), int(rng.random() < 0.3))
        for _ in range(rng.randint(1, 6)):
            bits = width if rng.random() < 0.7 else rng.randint(1, width - 1)
            value = word_for(rng, width, bench.pat, bench.mask)
            await send_word(bench, width, lsb_first, value, bits, gaps=rng.random() < 0.7)
        # after a clear nothing is left of the last word
        got = await bench.step(rng.randrange(2), 0, rng.randrange(16), 0)
        assert got == {"data_o": 0, "match_o": ALL_MATCH}, f"after a word: {got}"
    bench.finish()


@cocotb.test()
async def test_lane_reset_in_operation(dut):
    """cp_reset_in_operation: reset for 1 to 3 cycles in the middle of words
    (bits arriving while it is held): data_o and match_o show the reset
    state (data 0, every element still matching) with that cycle's bit; the
    next word is whole. A bit and a clear in one cycle: the bit shows in
    data_o, nothing of it is kept. Seed spi-lane-reset."""
    bench = LaneBench(dut, "spi-lane-reset")
    await bench.start()
    rng = bench.rng
    for n in range(60):
        width = rng.randint(4, 16)
        lsb_first = rng.randrange(2)
        bench.set_pattern(*random_masks(rng))
        value = word_for(rng, width, bench.pat, bench.mask)
        for k in range(rng.randint(1, width - 1)):
            idx = k if lsb_first else width - 1 - k
            await bench.step((value >> idx) & 1, 1, idx, 0)
        for _ in range(1 + n % 3):
            line, idx, bit = rng.randrange(2), rng.randrange(16), rng.randrange(2)
            got = await bench.step(line, bit, idx, rng.randrange(2), rst_n=0)
            want = (line << idx) if bit else 0
            assert got["data_o"] == want, f"data_o {got['data_o']:#x} in reset"
        got = await bench.step(rng.randrange(2), 0, rng.randrange(16), 0)
        assert got == {"data_o": 0, "match_o": ALL_MATCH}, f"after reset: {got}"
        await send_word(bench, width, lsb_first, word_for(rng, width, bench.pat, bench.mask),
                        width)
        # a bit together with a clear
        line, idx = rng.randrange(2), rng.randrange(16)
        got = await bench.step(line, 1, idx, 1)
        assert got["data_o"] == line << idx
        got = await bench.step(rng.randrange(2), 0, rng.randrange(16), 0)
        assert got == {"data_o": 0, "match_o": ALL_MATCH}, f"after a bit with a clear: {got}"
    bench.finish()
