"""Unit test of ot_trig_match: history, masked compare, error triggers, hit timing.

Inputs are driven cycle by cycle as a receiver would present them; every
cycle's hit_o is checked against the trigger model (spec section 5.1).
"""
BUILD = {
    "toplevel": "ot_trig_match",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_trig_match.sv"],
    "timeout_s": 300,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.ot_types import ChCfg, PAR_NONE
from model.trig_model import MatchModel, clamp_ch_cfg, width_mask

FULL_MASK = 0x1FF
RESET_CYCLES = 4


class Cycle:
    """Every input of one clock cycle."""
    __slots__ = ("cfg", "clear", "data_done", "data", "strobe", "par_err",
                 "framing", "brk", "done", "done_good", "note")

    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.clear = 0
        self.data_done = 0
        self.strobe = 0
        self.done = 0
        # Outside their qualifying cycles these carry whatever the receiver
        # happens to hold; random values check that the matcher ignores them.
        self.data = rng.getrandbits(9)
        self.par_err = rng.getrandbits(1)
        self.framing = rng.getrandbits(1)
        self.brk = rng.getrandbits(1)
        self.done_good = rng.getrandbits(1)
        self.note = ""


class Stimulus:
    """Builds a cycle list as ot_uart_rx would produce it, frame by frame."""

    def __init__(self, rng, cfg=None):
        self.rng = rng
        self.cfg = cfg if cfg is not None else ChCfg()
        self.cycles = []

    def _new(self):
        cycle = Cycle(self.cfg, self.rng)
        self.cycles.append(cycle)
        return cycle

    def idle(self, count=None):
        for _ in range(count if count is not None else self.rng.randint(3, 6)):
            self._new()

    def adopt(self, cfg):
        """clear_i for one cycle under the old settings, new ones after."""
        self.idle(self.rng.randint(1, 3))
        self._new().clear = 1
        self.cfg = cfg
        self.idle(self.rng.randint(1, 3))

    def frame(self, data, parity_err=0, framing1=0, brk=0, framing2=0,
              two_stop=None, note=""):
        rng = self.rng
        if two_stop is None:
            two_stop = framing2 or rng.random() < 0.3
        self.idle()
        first = self._new()
        first.data_done = 1
        first.data = data
        first.note = note
        # the stop strobe comes at least a bit time (>= 7 clocks) later
        for _ in range(rng.randint(6, 10)):
            self._new().data = data
        strobe = self._new()
        strobe.strobe = 1
        strobe.data = data
        strobe.par_err, strobe.framing, strobe.brk = parity_err, framing1, brk
        if brk or not two_stop:
            strobe.done = 1
            strobe.done_good = int(not (parity_err or framing1 or brk))
            return
        for _ in range(rng.randint(6, 10)):
            self._new().data = data
        done = self._new()
        done.data = data
        done.done = 1
        done.done_good = int(not (parity_err or framing1 or framing2))


class CycleModel:
    """ot_trig_match per cycle: expected hit_o, then the end-of-cycle update."""

    def __init__(self):
        self.match = MatchModel()
        self.pat_match_q = False
        self.log = []  # (cycle index, event) for cover points

    def step(self, index, cyc):
        self.match.set_cfg(cyc.cfg)
        hit = bool(cyc.strobe) and self.match.strobe_hit(
            self.pat_match_q, cyc.par_err, cyc.framing, cyc.brk)
        if cyc.data_done:
            self.pat_match_q = self.match.pattern_match(cyc.data)
        if cyc.done:
            if not cyc.done_good and any(v is not None for v in self.match.hist):
                self.log.append((index, "clear_by_frame"))
            self.match.complete(cyc.data, cyc.done_good)
        if cyc.clear:
            if any(v is not None for v in self.match.hist):
                self.log.append((index, "clear_by_adopt"))
            self.match.clear()
        return hit


async def start(dut):
    """Defined inputs and reset before the first clock edge."""
    dut.rst_ni.value = 0
    dut.cfg_i.value = ChCfg().pack()
    for name in ("clear_i", "data_done_i", "data_i", "strobe_i", "par_err_i",
                 "framing_i", "brk_i", "done_i", "done_good_i"):
        getattr(dut, name).value = 0
    Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def run_cycles(dut, cycles, label):
    """Drive each cycle after its rising edge, check hit_o mid-cycle.

    The loop is bounded by the cycle list, so it cannot hang.
    Returns the list of hit cycles.
    """
    model = CycleModel()
    hits = []
    last_packed = None
    for index, cyc in enumerate(cycles):
        await RisingEdge(dut.clk_i)
        packed = cyc.cfg.pack()
        if packed != last_packed:
            dut.cfg_i.value = packed
            last_packed = packed
        dut.clear_i.value = cyc.clear
        dut.data_done_i.value = cyc.data_done
        dut.data_i.value = cyc.data
        dut.strobe_i.value = cyc.strobe
        dut.par_err_i.value = cyc.par_err
        dut.framing_i.value = cyc.framing
        dut.brk_i.value = cyc.brk
        dut.done_i.value = cyc.done
        dut.done_good_i.value = cyc.done_good
        expected = model.step(index, cyc)
        await FallingEdge(dut.clk_i)
        actual = int(dut.hit_o.value)
        assert actual == int(expected), (
            f"{label}: cycle {index} (strobe={cyc.strobe} par={cyc.par_err} "
            f"framing={cyc.framing} brk={cyc.brk} {cyc.note}): hit_o {actual}, "
            f"model {int(expected)}; history {model.match.hist}, "
            f"cfg {clamp_ch_cfg(cyc.cfg)}")
        if expected:
            hits.append(index)
    return hits, model.log


def pattern_cfg(length, data_bits, pat, masks, **extra):
    return ChCfg(data_bits=data_bits, pat_len=length,
                 pat_byte=list(pat) + [0] * (4 - len(pat)),
                 pat_mask=list(masks) + [0] * (4 - len(masks)), **extra)


def strobe_hits(cycles, hits):
    """The frames (by order) whose strobe hit."""
    strobes = [i for i, cyc in enumerate(cycles) if cyc.strobe]
    return [strobes.index(i) for i in hits]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_reset_clears_history(dut):
    """After reset the history is empty: a pattern needs all its bytes again.

    Flops start random, so stale valid bits would show as an early hit.
    Cover: cp_match_clear (reset).
    """
    rng = random.Random("trig-match-reset")
    cfg = pattern_cfg(4, 8, [0x11, 0x22, 0x33, 0x44], [FULL_MASK] * 4)
    stim = Stimulus(rng, cfg)
    stim.idle(2)
    # Whatever the random history holds, a lone last byte must not match.
    stim.frame(0x44)
    for value in (0x11, 0x22, 0x33, 0x44):
        stim.frame(value)
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "reset")
    assert strobe_hits(stim.cycles, hits) == [4]
    dut._log.info("cover: cp_match_clear (reset)")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_lengths_masks_widths(dut):
    """Pattern lengths 1..4 with partial masks over 5..9-bit widths.

    For each width and length: the exact pattern hits; a flip of an
    uncompared bit still hits; a flip of a compared bit misses; pattern and
    mask bits at and above data_bits never matter.
    Cover: cp_match_len_1_4.
    """
    rng = random.Random("trig-match-lengths")
    stim = Stimulus(rng)
    expected_frames = []
    missing_frames = []
    frame_no = 0
    for data_bits in range(5, 10):
        wmask = width_mask(data_bits)
        for length in range(1, 5):
            pat = [rng.getrandbits(data_bits) for _ in range(length)]
            masks = []
            for _ in range(length):
                mask = rng.getrandbits(data_bits) | 1  # at least one compared bit
                masks.append(mask | (rng.getrandbits(9) & ~wmask & FULL_MASK))
            # set bits above the width in the pattern: never compared
            pat_hw = [p | (rng.getrandbits(9) & ~wmask & FULL_MASK) for p in pat]
            stim.adopt(pattern_cfg(length, data_bits, pat_hw, masks))
            frames = list(pat)
            # exact pattern, then with uncompared bits flipped in every byte
            loose = [(p ^ (~m & wmask)) for p, m in zip(pat, masks)]
            # and one compared bit wrong in the last byte
            wrong = list(pat)
            low_bit = masks[-1] & -masks[-1] & wmask
            wrong[-1] ^= low_bit
            for seq, should_hit in ((frames, True), (loose, True), (wrong, False)):
                for value in seq:
                    stim.frame(value, note=f"w{data_bits} L{length}")
                    frame_no += 1
                (expected_frames if should_hit else missing_frames).append(frame_no - 1)
                # break the history so the next sequence starts afresh
                stim.frame(0, parity_err=1)
                frame_no += 1
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "lengths")
    got = strobe_hits(stim.cycles, hits)
    # The model's result must show the intended hits (the test is not vacuous).
    for frame in expected_frames:
        assert frame in got, f"model: expected hit on frame {frame}"
    for frame in missing_frames:
        assert frame not in got, f"model: unexpected hit on frame {frame}"
    dut._log.info("cover: cp_match_len_1_4 (%d hits)", len(got))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_width_mask_on_data(dut):
    """Data bits above data_bits are outside width_mask and never compared.

    data_i carries random bits at and above data_bits both in the current
    frame and in the history entries. Cover: cp_match_len_1_4.
    """
    rng = random.Random("trig-match-width-data")
    stim = Stimulus(rng)
    for data_bits in range(5, 9):
        wmask = width_mask(data_bits)
        pat = [rng.getrandbits(data_bits) for _ in range(3)]
        stim.adopt(pattern_cfg(3, data_bits, pat, [FULL_MASK] * 3))
        for value in pat:
            stim.frame(value | (rng.getrandbits(9) & ~wmask & FULL_MASK) | (1 << 8))
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "width")
    assert strobe_hits(stim.cycles, hits) == [2, 5, 8, 11]
    dut._log.info("cover: cp_match_len_1_4 (width mask)")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_overlap(dut):
    """Occurrences overlap: A A on A A A hits twice, A B A on A B A B A twice,
    A A A A on six A's three times. Cover: cp_match_overlap.
    """
    rng = random.Random("trig-match-overlap")
    stim = Stimulus(rng)
    cases = [([0x41, 0x41], [0x41] * 3, [1, 2]),
             ([0x0A, 0x0B, 0x0A], [0x0A, 0x0B, 0x0A, 0x0B, 0x0A], [2, 4]),
             ([0x155] * 4, [0x155] * 6, [3, 4, 5])]
    offset = 0
    expected = []
    for pat, frames, hit_frames in cases:
        stim.adopt(pattern_cfg(len(pat), 9, pat, [FULL_MASK] * len(pat)))
        for value in frames:
            stim.frame(value)
        expected += [offset + n for n in hit_frames]
        offset += len(frames)
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "overlap")
    assert strobe_hits(stim.cycles, hits) == expected
    dut._log.info("cover: cp_match_overlap")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_clear_sources(dut):
    """Parity error, first- and second-stop framing error, break and clear_i
    each empty the history: a pattern spanning them does not match, and
    the full pattern after them does. Cover: cp_match_clear.
    """
    rng = random.Random("trig-match-clear")
    cfg = pattern_cfg(3, 8, [0x31, 0x32, 0x33], [FULL_MASK] * 3)
    stim = Stimulus(rng, cfg)
    breakers = [("parity", dict(parity_err=1)),
                ("framing1", dict(framing1=1)),
                ("framing2", dict(framing2=1)),
                ("break", dict(brk=1))]
    expected = []
    frame_no = 0
    for where in (1, 2):  # break the pattern after one or two of its bytes
        for name, flags in breakers + [("clear_i", None)]:
            for value in [0x31, 0x32, 0x33][:where]:
                stim.frame(value)
                frame_no += 1
            if flags is None:
                stim.adopt(cfg)
            else:
                data = 0 if name == "break" else rng.choice([0x31, 0x32, 0x33])
                stim.frame(data, note=name, **flags)
                frame_no += 1
            for value in [0x31, 0x32, 0x33][where:]:
                stim.frame(value)
                frame_no += 1
            for value in (0x31, 0x32, 0x33):
                stim.frame(value)
                frame_no += 1
            expected.append(frame_no - 1)
    await start(dut)
    hits, log = await run_cycles(dut, stim.cycles, "clear")
    assert strobe_hits(stim.cycles, hits) == expected
    kinds = {event for _, event in log}
    assert kinds == {"clear_by_frame", "clear_by_adopt"}
    dut._log.info("cover: cp_match_clear (error, break, adoption)")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_error_triggers(dut):
    """Each error trigger alone and all combined, with and without a pattern.

    A frame whose pattern matches but that has a strobe-cycle error fires
    only through an enabled error trigger; a second-stop framing error does
    not retract a pattern hit but does clear the history.
    Cover: cp_match_clear.
    """
    rng = random.Random("trig-match-errors")
    stim = Stimulus(rng)
    enables = [(0, 0, 0), (1, 0, 0), (0, 1, 0), (0, 0, 1), (1, 1, 1)]
    expected = []
    frame_no = 0
    for par_en, fr_en, brk_en in enables:
        for pat_len in (0, 1):
            cfg = pattern_cfg(pat_len, 8, [0x00], [FULL_MASK], trig_parity_en=par_en,
                              trig_framing_en=fr_en, trig_break_en=brk_en,
                              parity=1)
            stim.adopt(cfg)
            # pattern byte 0x00 matches every frame below, including the break
            frames = [dict(parity_err=1), dict(framing1=1), dict(brk=1),
                      dict(parity_err=1, framing1=1), dict(framing2=1), dict()]
            for flags in frames:
                stim.frame(0x00, note=str(flags), **flags)
                fires = ((par_en and flags.get("parity_err", 0))
                         or (fr_en and flags.get("framing1", 0))
                         or (brk_en and flags.get("brk", 0))
                         or (pat_len == 1 and not (flags.get("parity_err") or
                                                   flags.get("framing1") or
                                                   flags.get("brk"))))
                if fires:
                    expected.append(frame_no)
                frame_no += 1
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "errors")
    assert strobe_hits(stim.cycles, hits) == expected
    dut._log.info("cover: cp_match_clear (errors)")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_pat_len_zero_and_above_four(dut):
    """pat_len 0 never fires a pattern hit (even with every mask 0); pat_len
    5, 6 and 7 read as 4 (spec 2.1). Cover: cp_match_len_1_4.
    """
    rng = random.Random("trig-match-pat-len")
    stim = Stimulus(rng)
    expected = []
    frame_no = 0
    stim.adopt(pattern_cfg(0, 8, [1, 2, 3, 4], [0, 0, 0, 0]))
    for value in (1, 2, 3, 4, 5):
        stim.frame(value)
        frame_no += 1
    for length in (5, 6, 7):
        stim.adopt(pattern_cfg(length, 8, [1, 2, 3, 4], [FULL_MASK] * 4))
        for value in (9, 1, 2, 3, 4, 4):
            stim.frame(value)
            frame_no += 1
        expected.append(frame_no - 2)
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "pat_len")
    assert strobe_hits(stim.cycles, hits) == expected
    dut._log.info("cover: cp_match_len_1_4 (pat_len 5..7)")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_hit_only_in_strobe_cycle(dut):
    """hit_o is combinational from the strobe-cycle inputs and high only then.

    The error flags are set in the strobe cycle only, with random values in
    every other cycle; a pattern that matches every byte (mask 0, L=1) would
    show any hit_o outside the strobe. Cover: none of section 13 alone
    (the unit side of cp_trig_latency).
    """
    rng = random.Random("trig-match-strobe-only")
    cfg = pattern_cfg(1, 8, [0], [0], trig_parity_en=1, trig_framing_en=1,
                      trig_break_en=1)
    stim = Stimulus(rng, cfg)
    for _ in range(20):
        kind = rng.choice(["good", "parity", "framing1", "break", "framing2"])
        flags = {"good": {}, "parity": dict(parity_err=1), "framing1": dict(framing1=1),
                 "break": dict(brk=1), "framing2": dict(framing2=1)}[kind]
        stim.frame(0 if kind == "break" else rng.getrandbits(8), note=kind, **flags)
    await start(dut)
    hits, _ = await run_cycles(dut, stim.cycles, "strobe-only")
    strobes = [i for i, cyc in enumerate(stim.cycles) if cyc.strobe]
    assert hits == strobes


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_random(dut):
    """Random settings, frames, errors and adoptions against the model.

    Patterns are drawn from a small alphabet so that matches, overlaps and
    clears are frequent. Cover: cp_match_len_1_4, cp_match_overlap,
    cp_match_clear.
    """
    await start(dut)
    await random_run(dut, "trig-match-random-a")
    # reset in operation, then a second seed: the history must start empty
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await random_run(dut, "trig-match-random-b")


async def random_run(dut, seed):
    rng = random.Random(seed)
    stim = Stimulus(rng)
    for _ in range(40):
        data_bits = rng.randint(5, 9)
        alphabet = [rng.getrandbits(data_bits) for _ in range(3)]
        length = rng.randint(0, 4)
        cfg = ChCfg(data_bits=data_bits, parity=rng.choice([PAR_NONE, 1, 2]),
                    two_stop=rng.getrandbits(1), pat_len=length,
                    pat_byte=[rng.choice(alphabet) | (rng.getrandbits(9) & ~width_mask(data_bits) & FULL_MASK)
                              for _ in range(4)],
                    pat_mask=[rng.choice([FULL_MASK, rng.getrandbits(9)]) for _ in range(4)],
                    trig_parity_en=rng.getrandbits(1), trig_framing_en=rng.getrandbits(1),
                    trig_break_en=rng.getrandbits(1))
        stim.adopt(cfg)
        for _ in range(30):
            roll = rng.random()
            if roll < 0.06:
                stim.frame(0, brk=1)
            elif roll < 0.12:
                stim.frame(rng.choice(alphabet), parity_err=1)
            elif roll < 0.16:
                stim.frame(rng.choice(alphabet), framing1=1)
            elif roll < 0.20:
                stim.frame(rng.choice(alphabet), framing2=1)
            elif roll < 0.22:
                stim.adopt(cfg)
            else:
                stim.frame(rng.choice(alphabet))
    hits, log = await run_cycles(dut, stim.cycles, seed)
    frames_hit = strobe_hits(stim.cycles, hits)
    consecutive = sum(1 for a, b in zip(frames_hit, frames_hit[1:]) if b == a + 1)
    dut._log.info("%s: %d cycles, %d hits, %d consecutive, %d clears", seed,
                  len(stim.cycles), len(hits), consecutive, len(log))
    assert hits, "random run produced no hit: stimulus too weak"
    if consecutive:
        dut._log.info("cover: cp_match_overlap (random)")
    if log:
        dut._log.info("cover: cp_match_clear (random)")
    dut._log.info("cover: cp_match_len_1_4 (random)")
