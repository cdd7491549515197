"""odeon_a429 top level: the reference of the gap check (doc/odeon_a429.rst
sections 4.3, 4.4 and 4.6). Which rule judges a word's gap depends on how
the word before it ended: the tight rule 31 (gap + M) < 5 span32 after a
word that reached its 32nd leading edge, the fixed ``gap_min`` after a word
cut short in RZ before it (``ref32`` is cleared at every start), and no
check on the first word after SYNC (``ref_ok`` 0); ``over`` on the word a
33rd bit without a gap starts. High speed, all four channels at once, gap
trigger enabled in pulse mode (each flagged gap is a hit, and in pulse mode
each hit is a one-cycle trig_o pulse, so trig_o against the model checks
every flagged gap, not only the first):

* channels 0 and 1 (``gap_min`` 2,300 and 3,500): words cut after 1, 8 and
  31 bits before any complete word (span32 never measured), the next
  leading edge ``gap_min`` - 1 (flagged) or ``gap_min`` (not) cycles after
  the cut word's last one; then a complete word at 100 kb/s, a cut word and
  a gap on which the two rules disagree (channel 0: only the tight rule of
  the complete word would flag it; channel 1: only the fixed rule does);
* channel 2: the tight rule one cycle below and at its boundary after words
  at 100 kb/s, where 31 (gap + M) meets 5 span32 exactly (span32 15,500);
  a 33rd bit without a gap (``over`` and ``gap_err`` on the word it starts,
  itself cut after 3 bits), then a gap that only the long word's stale
  tight rule would flag; then the tight rule one cycle below and at its
  boundary after words of span32 15,501 (5 span32 mod 31 = 5), where a
  span32 one cycle short (15,500) would move the boundary down by one and
  leave the gap one below unflagged;
* channel 3 (``gap_min`` 3,500): the tight boundary after words at 99 kb/s
  (span32 not a multiple of 31); then each way out to SYNC (a band swap in
  bit 32, a stuck band, the invalid state in a word and in GAP), each
  followed by a word whose gap the rule of a kept ``ref_ok`` would flag:
  not checked, no ``gap_err`` (nor ``over``, which cannot arise there
  whatever ``ref_ok``: GAP follows SYNC only after ``null_max`` cycles of
  NULL). The start by the invalid state in GAP comes at a gap the fixed
  rule of the cut word before it would flag: no ``gap_err`` (section 4.4:
  no gap check on a start by ``bad``).

Memory and trig_o equal the model. Beside it, an independent oracle from
the stimulus: per channel and in order, every item in memory is the word
sent (bits, count, timestamp of its first edge) with the flags the
specification gives, its ``gap_err`` and ``over`` computed from the pin
sample cycles of the line's edges by the rules above. The stimulus asserts
that each gap is the one it aims at and separates the rules it is meant to.
"""
BUILD = {
    "toplevel": "tb_odeon_a429",
    "sources": ["rtl/a429/odeon_a429.f", "tests/a429/a429_cfg_flat.sv",
                "tests/a429/tb_odeon_a429.sv"],
    "timeout_s": 600,
}

from dataclasses import dataclass

import cocotb

import a429_line
from a429_bench import A429Bench, GlbCfg, N_CH, split
from a429_line import BOTH, HIGH, NULL, ONE, ZERO, Fault
from a429_session import RING, capture, channels
from model.a429_model import GAP_MRG, SPEED_HIGH, TRIG_EN_NAMES, clamp
from model.ot_types import TRIG_PULSE

CYCLE_NS = 20
RATE = a429_line.HS_NOMINAL          # 10 us: 500 cycles a bit, span32 15,500 = 31 x 500
SLOW_RATE = 99_000                   # about 505 cycles a bit: span32 not a multiple of 31
MARGIN = GAP_MRG[SPEED_HIGH]         # M of the tight rule
# Levels the stimulus adds beside the words, cycles: far from the filter
# length and from null_max, so that no row depends on a cycle's rounding.
BAD_LEN = 100                        # the invalid state
NULL_SPARE = 150                     # NULL beyond null_max where SYNC or a cut needs it
STUCK_LEN = 1_100                    # a stuck band: above null_max (1,000)
WIDE_GAP_MIN = 3_500                 # 70 us: well above five bit times
CONTESTED_WIDE = 3_000               # under WIDE_GAP_MIN, above the tight boundary
# A span32 of 15,501 cycles: 31 Y = 310,020 ns exactly (the driver places
# bit k at the first edge + round(k Y), so bit 32 lands 310,020 ns after bit
# 1 whatever the start). 5 x 15,501 = 77,505 is 5 mod 31: the tight
# boundary is 2,501 - M, and a span32 one cycle short (77,500, a multiple of
# 31) gives 2,500 - M, where the gap one below the boundary escapes.
ODD_SPAN = 15_501
ODD_RATE = 31e9 / (ODD_SPAN * CYCLE_NS)     # about 99,993.5 b/s
PULSE_RING = GlbCfg(ring_base=RING.ring_base, ring_size=RING.ring_size, pre_depth=32,
                    flush_timeout=40, trig_mode=TRIG_PULSE)
SYNC_RULE = ("sync",)
FIXED_RULE = ("fixed",)


@dataclass
class Expect:
    """One item the specification gives for the stimulus: the word's start
    (its first leading edge or the invalid state, ns), bits, count, the
    flags that do not depend on the gap, and the gap rule of its start."""
    t_start: int
    word: int
    count: int
    rule: tuple
    cut: int = 0
    win_err: int = 0
    inv: int = 0
    by_bad: bool = False
    want_gap: int = None       # the lead-to-lead gap the stimulus aims at, cycles
    other: tuple = None        # a rule whose verdict on this gap must differ
    what: str = ""


def word_bits(bits):
    return sum(b << i for i, b in enumerate(bits))


def tight_rule(sent):
    """The reference a word that reached its 32nd leading edge leaves."""
    return ("tight", sent.pulse_starts[0], sent.pulse_starts[31])


def tight_boundary(span):
    """The smallest gap the tight rule does not flag: 31 (gap + M) >= 5 S."""
    return -(-5 * span // 31) - MARGIN


class Script:
    """One channel's stimulus and the items it must give, with the gap rule
    each start is judged by (section 4.3): the channel starts in SYNC (its
    enable), a word with 32 leading edges ending in GAP leaves the tight
    rule, a word cut in RZ the fixed one, every way out to SYNC no check.
    Words at a fixed rate and X = Y / 2; each word's first leading edge is
    placed ``gap`` cycles after the last one."""

    def __init__(self, line, cfg):
        self.line = line
        self.cfg = clamp(cfg)
        self.rule = SYNC_RULE
        self.last_lead = None
        self.need_null = self.cfg.null_max + NULL_SPARE
        self.expect = []

    def _word(self, gap, rate=RATE, fault=None):
        line = self.line
        if gap is not None:
            t_start = self.last_lead + gap * CYCLE_NS
            assert t_start > line.events[-1][0], \
                "stimulus: a gap shorter than the word before it"
            line.t = t_start
        if line.events and self.need_null:
            null_ns = line.t - line.events[-1][0]
            assert null_ns >= self.need_null * CYCLE_NS, \
                f"stimulus: {null_ns} ns of NULL where null_max must pass"
        return line.word(a429_line.random_word(line.rng), HIGH, rate=rate, x_frac=0.5,
                         gap_ns=0, fault=fault)

    def _add(self, sent, count, gap, what, other=None, **flags):
        self.expect.append(Expect(sent.pulse_starts[0], word_bits(sent.bits[:count]), count,
                                  self.rule, want_gap=gap, other=other, what=what, **flags))

    def _to_sync(self, last_lead):
        self.rule, self.last_lead = SYNC_RULE, last_lead
        self.need_null = self.cfg.null_max + NULL_SPARE

    def complete(self, gap=None, rate=RATE, what="complete", other=None):
        sent = self._word(gap, rate)
        self._add(sent, 32, gap, what, other)
        self.rule, self.last_lead, self.need_null = tight_rule(sent), sent.pulse_starts[31], 0
        return sent

    def cut(self, bits, gap=None, what=None, other=None):
        """A word cut short in RZ after ``bits`` bits: GAP follows."""
        sent = self._word(gap, fault=Fault(kind="cut", bit=bits))
        self._add(sent, bits, gap, what or f"cut after {bits}", other, cut=1)
        self.rule, self.last_lead = FIXED_RULE, sent.pulse_starts[bits - 1]
        self.need_null = self.cfg.null_max + NULL_SPARE
        return sent

    def long(self, extra, gap=None, what="33 bits and more", other=None):
        """32 bits and ``extra`` more at the word's timing: the extra bits
        are a word of their own, started with ``over`` one bit time after
        the 32nd leading edge and cut short after them."""
        sent = self._word(gap, fault=Fault(kind="long", value=extra))
        self._add(sent, 32, gap, what, other)
        self.rule = tight_rule(sent)
        self.expect.append(Expect(sent.pulse_starts[32], word_bits(sent.bits[32:]), extra,
                                  self.rule, cut=1, what="bits 33 on",
                                  want_gap=(sent.pulse_starts[32] - sent.pulse_starts[31])
                                  // CYCLE_NS))
        self.rule, self.last_lead = FIXED_RULE, sent.pulse_starts[-1]
        self.need_null = self.cfg.null_max + NULL_SPARE
        return sent

    def swap_in_bit32(self, gap=None, what="swap in bit 32"):
        """Bit 32's band changes to the other band: 32 leading edges (span32
        measured, ref32 set), win_err, SYNC."""
        sent = self._word(gap, fault=Fault(kind="swap", bit=31))
        self._add(sent, 32, gap, what, win_err=1)
        self._to_sync(sent.pulse_starts[31])
        return sent

    def stuck(self, bits, gap=None, what="stuck band"):
        """Bit ``bits``'s band lasts STUCK_LEN: win_err and cut, SYNC."""
        sent = self._word(gap, fault=Fault(kind="stuck", bit=bits - 1,
                                           value=STUCK_LEN * CYCLE_NS))
        self._add(sent, bits, gap, what, win_err=1, cut=1)
        self._to_sync(sent.pulse_starts[bits - 1])
        return sent

    def inv_in_word(self, bits, gap=None, what="invalid state in RZ"):
        """``bits`` bits, then the invalid state early in the NULL after the
        last one (RZ, long before null_max): inv, SYNC."""
        sent = self._word(gap, fault=Fault(kind="cut", bit=bits))
        self._add(sent, bits, gap, what, inv=1)
        line = self.line
        line.t = sent.pulse_ends[-1] + BAD_LEN * CYCLE_NS
        line.hold(BOTH, BAD_LEN * CYCLE_NS)
        line.null(0)
        self._to_sync(sent.pulse_starts[bits - 1])
        return sent

    def inv_in_gap(self, null_cycles, other, what="invalid state in GAP"):
        """The invalid state ``null_cycles`` after the last level, in GAP: a
        word of count 0 with inv and no gap check (a start by ``bad``), SYNC.
        ``other``: the rule a leading edge there would be judged by (the
        script's present one); the oracle asserts it flags this gap."""
        line = self.line
        assert null_cycles >= self.need_null, "stimulus: the invalid state before GAP"
        assert other == self.rule and other != SYNC_RULE, \
            f"stimulus: {other} is not the rule in force ({self.rule})"
        line.t = line.events[-1][0] + null_cycles * CYCLE_NS
        self.expect.append(Expect(line.t, 0, 0, SYNC_RULE, inv=1, by_bad=True, other=other,
                                  what=what))
        line.hold(BOTH, BAD_LEN * CYCLE_NS)
        line.null(0)
        self._to_sync(self.last_lead)

    def gap_after_null(self, cycles):
        """The gap that puts the next leading edge ``cycles`` of NULL after
        the last level: the shortest a SYNC lets through is null_max."""
        line = self.line
        return (line.events[-1][0] + cycles * CYCLE_NS - self.last_lead) // CYCLE_NS

    def finish(self):
        """NULL long enough for the last word to be cut and stored."""
        line = self.line
        line.t = max(line.t, line.events[-1][0] + 2 * self.cfg.null_max * CYCLE_NS)
        line.null(0)


class Oracle:
    """gap_err and over of each start from the pin sample cycles and the
    rules of sections 4.3 and 4.4: the gap is the time from the line's
    previous leading edge (NULL to a band, in any state) to the start, the
    level before it the NULL just ended."""

    def __init__(self, bench):
        self.bench = bench

    def sample(self, t_ns):
        return self.bench.sample_cycle(self.bench.pin_ps(t_ns))

    def span(self, rule):
        return self.sample(rule[2]) - self.sample(rule[1])

    def verdict(self, rule, gap, cfg):
        if rule[0] == "fixed":
            return gap < cfg.gap_min
        return 31 * (gap + MARGIN) < 5 * self.span(rule)

    def flags(self, script, exp):
        """(gap_err, over, gap, NULL before the start) of an item."""
        events = script.line.events
        before = [(t, level) for t, level in events if t < exp.t_start]
        assert not before or before[-1][1] == NULL, f"{exp.what}: the start does not follow NULL"
        leads = [t for index, (t, level) in enumerate(before)
                 if level in (ONE, ZERO) and (index == 0 or before[index - 1][1] == NULL)]
        gap = self.sample(exp.t_start) - self.sample(leads[-1]) if leads else None
        # a channel's first word: NULL since the release
        null = self.sample(exp.t_start) - (self.sample(before[-1][0]) if before else 0)
        if exp.want_gap is not None:
            assert gap == exp.want_gap, f"{exp.what}: gap {gap} cycles, meant {exp.want_gap}"
        if exp.by_bad or exp.rule == SYNC_RULE:
            if exp.other is not None:
                assert self.verdict(exp.other, gap, script.cfg), \
                    f"{exp.what}: gap {gap} would not be flagged by the {exp.other[0]} rule"
            return 0, 0, gap, null
        gap_err = self.verdict(exp.rule, gap, script.cfg)
        if exp.other is not None:
            assert self.verdict(exp.other, gap, script.cfg) != gap_err, \
                f"{exp.what}: gap {gap} does not separate the {exp.rule[0]} rule from the " \
                f"{exp.other[0]} rule"
        return int(gap_err), int(null < script.cfg.null_max), gap, null


@cocotb.test()
async def gap_reference(dut):
    bench = A429Bench(dut, "gap_reference")
    await bench.start()
    assert N_CH >= 4, "the cases are spread over four channels"
    oracle = Oracle(bench)
    chans = channels(HIGH, trig_en=TRIG_EN_NAMES["gap"])
    chans[1].gap_min = WIDE_GAP_MIN
    chans[3].gap_min = WIDE_GAP_MIN
    scripts = {}

    def span(sent):
        return oracle.span(tight_rule(sent))

    def fill(lines):
        for line in lines[:4]:
            scripts[line.channel] = Script(line, chans[line.channel])
        default_min, wide_min, boundaries, to_sync = (scripts[c] for c in range(4))

        # channels 0 and 1: cut words before any complete word, the fixed
        # rule at gap_min - 1 and gap_min after each count
        for script in (default_min, wide_min):
            gap_min = script.cfg.gap_min
            first_gap, second_gap = ((gap_min - 1, gap_min) if script is default_min
                                     else (gap_min, gap_min - 1))
            script.cut(1, what="cut after 1, first after SYNC")
            script.cut(8, first_gap, what="after a cut 1")
            script.cut(31, second_gap, what="after a cut 8")
            ref = script.complete(first_gap, what="after a cut 31")
            # a cut word after the complete one, its gap judged by the
            # tight rule (clean at five bit times lead to lead: the boundary
            # plus M), then a gap on which the two rules disagree: the fixed
            # rule is the specification's
            script.cut(8, tight_boundary(span(ref)) + MARGIN, what="cut after a complete word",
                       other=FIXED_RULE if script is wide_min else None)
            contested = gap_min if script is default_min else CONTESTED_WIDE
            script.cut(1, contested, what="after a cut word that followed a complete one",
                       other=tight_rule(ref))

        # channel 2: the tight boundary where 31 (gap + M) == 5 span32 can
        # be met exactly, then a 33rd bit
        first_word = boundaries.complete(what="first after SYNC")
        below = boundaries.complete(tight_boundary(span(first_word)) - 1,
                                    what="tight, one below", other=FIXED_RULE)
        long_word = boundaries.long(3, tight_boundary(span(below)), what="tight, at the boundary")
        # after the word of the extra bits (3 leading edges): the fixed
        # rule, where the long word's stale tight rule would flag; the gap
        # midway between gap_min (2,300) and the stale tight boundary (2,380)
        stale_gap = (boundaries.cfg.gap_min + tight_boundary(span(long_word))) // 2
        boundaries.cut(1, stale_gap, what="after the over word", other=tight_rule(long_word))
        # then span32 15,501: the first word judged by the fixed rule of the
        # cut word (clean at gap_min), the next two by the tight rule one
        # below and at a boundary that is not an integer
        odd_first = boundaries.complete(boundaries.cfg.gap_min, rate=ODD_RATE,
                                        what="span32 15,501, after a cut")
        assert span(odd_first) == ODD_SPAN, f"stimulus: span32 {span(odd_first)}"
        odd_below = boundaries.complete(tight_boundary(span(odd_first)) - 1, rate=ODD_RATE,
                                        what="tight, one below, 5 S mod 31 = 5",
                                        other=FIXED_RULE)
        assert span(odd_below) == ODD_SPAN, f"stimulus: span32 {span(odd_below)}"
        boundaries.complete(tight_boundary(span(odd_below)), rate=ODD_RATE,
                            what="tight, at, 5 S mod 31 = 5")

        # channel 3: the tight boundary at 99 kb/s, then every way out to
        # SYNC, each followed by the shortest gap a SYNC lets through
        first_word = to_sync.complete(rate=SLOW_RATE, what="first after SYNC")
        below = to_sync.complete(tight_boundary(span(first_word)) - 1, rate=SLOW_RATE,
                                 what="tight, one below")
        swap = to_sync.swap_in_bit32(tight_boundary(span(below)),
                                     what="swap in bit 32, tight, at")
        to_sync.cut(1, to_sync.gap_after_null(to_sync.need_null), what="first after the swap",
                    other=tight_rule(swap))
        # gap_min + 100: clear of the fixed rule, so that only the fault
        # flags the word
        to_sync.stuck(3, to_sync.cfg.gap_min + 100)
        to_sync.cut(1, to_sync.gap_after_null(to_sync.need_null),
                    what="first after the stuck band", other=FIXED_RULE)
        to_sync.inv_in_word(2, to_sync.cfg.gap_min + 100)
        to_sync.cut(1, to_sync.gap_after_null(to_sync.need_null),
                    what="first after the invalid state in RZ", other=FIXED_RULE)
        # after the cut word above: the fixed rule would flag this gap
        to_sync.inv_in_gap(to_sync.need_null, FIXED_RULE)
        to_sync.cut(1, to_sync.gap_after_null(to_sync.need_null),
                    what="first after the invalid state in GAP", other=FIXED_RULE)
        for script in scripts.values():
            script.finish()

    chain, records, lines = await capture(bench, chans, fill, glb=PULSE_RING, speed=HIGH)
    # the arm the bench set, not the model's reading of it
    arm = bench.last_arm(chain)
    by_ch = {}
    for head, data, _, _ in split(records):
        by_ch.setdefault(head.channel, []).append((head, data))
    tight_seen, fixed_seen, first_seen, bad_seen, over_seen = set(), set(), set(), set(), 0
    # tight cases whose verdict a span32 one cycle short / long would change
    short_caught, long_caught = set(), set()
    for channel, script in scripts.items():
        got = by_ch.get(channel, [])
        assert len(got) == len(script.expect), \
            f"channel {channel}: {len(got)} items in memory, {len(script.expect)} expected"
        for (head, data), exp in zip(got, script.expect):
            gap_err, over, gap, null = oracle.flags(script, exp)
            want = {"ts": bench.ts_of(exp.t_start, arm), "speed": 0, "par_err": 0,
                    "gap_err": gap_err, "win_err": exp.win_err, "cut": exp.cut, "over": over,
                    "inv": exp.inv, "hit": gap_err}
            have = {name: getattr(head, name) for name in want}
            assert have == want and (data.word, data.count) == (exp.word, exp.count), \
                (f"channel {channel}, {exp.what} (gap {gap}, NULL {null}, rule "
                 f"{exp.rule[0]}): head {have} word {data.word:#x}/{data.count}, expected "
                 f"{want} word {exp.word:#x}/{exp.count}")
            detail = ""
            if exp.rule[0] == "tight":
                span32 = oracle.span(exp.rule)
                detail = f"span32 {span32}, 31 (gap + M) - 5 span32 = " \
                         f"{31 * (gap + MARGIN) - 5 * span32}"
                offset = gap - tight_boundary(span32)
                tight_seen.add((offset, gap_err, 5 * span32 % 31 == 0))
                if (31 * (gap + MARGIN) < 5 * (span32 - 1)) != gap_err:
                    short_caught.add((offset, span32))
                if (31 * (gap + MARGIN) < 5 * (span32 + 1)) != gap_err:
                    long_caught.add((offset, span32))
            elif exp.rule[0] == "fixed":
                detail = f"gap_min {script.cfg.gap_min}"
                fixed_seen.add((gap - script.cfg.gap_min, gap_err, exp.count))
            elif exp.by_bad:
                bad_seen.add(exp.what)
            elif exp.other is not None:
                first_seen.add(exp.what)
            over_seen += over
            dut._log.info("channel %d %-46s %-5s gap %5s NULL %5s: gap_err %d over %d  %s",
                          channel, exp.what, "bad" if exp.by_bad else exp.rule[0], gap, null,
                          gap_err, over, detail)
    # the boundaries of section 13's cp_gap_threshold: the tight rule one
    # below (flagged) and at the boundary (not), each where 5 span32 is a
    # multiple of 31 (the boundary an integer: 31 (gap + M) == 5 span32 at
    # it) and where it is not; gap_min - 1 and gap_min
    assert {(-1, 1, True), (0, 0, True), (-1, 1, False), (0, 0, False)} <= tight_seen, \
        tight_seen
    # a decoder whose span32 is one cycle short would not flag some gap one
    # below, one whose span32 is one cycle long would flag some gap at
    assert any(offset == -1 for offset, _ in short_caught), short_caught
    assert any(offset == 0 for offset, _ in long_caught), long_caught
    assert {(-1, 1), (0, 0)} <= {(offset, flag) for offset, flag, _ in fixed_seen}, fixed_seen
    bench.cover("cp_gap_threshold")
    assert over_seen == 1
    bench.cover("cp_over")
    assert len(first_seen) == 4, first_seen
    assert len(bad_seen) == 1, bad_seen
    bench.cover("cp_gap_first_word")
