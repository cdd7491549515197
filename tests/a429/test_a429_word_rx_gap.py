"""Directed unit test of oa_word_rx's gap reference (doc/odeon_a429.rst 4.3,
4.4, 4.6): after every way a word can end, the rule that judges the next
word's gap and whether it is judged at all. A word of 32 leading edges
that ends complete leaves the tight rule (31 (bt + M) < 5 span32, M the
active speed's margin); a word cut short in RZ before its 32nd leading edge
leaves the fixed rule (bt < gap_min), whatever span32 a word before it
measured; a word that ends in SYNC (stuck band, band to band, the invalid
state in PULSE, RZ or GAP), a disable and a change of speed leave no check
(ref_ok 0), and so does a reset. Each next gap is one below and at the
threshold of the rule that applies, one that only the other rule would
flag, and lead times within null_max of bit 32's pulse (over). The tight
thresholds are taken at spans S with 5 S mod 31 of 0, 1, 5 and 30 at both
speeds (and 15 at high speed), so that a span32 one cycle short or one cycle
long moves at least one of them at each speed.

Conditioned-symbol levels of at least L cycles, small windows, the packer
ready at once, no arm. Every output is compared with the model (its WordRx)
in every cycle; each word's gap_err, over, count, cut, inv, win_err,
timestamp, bits, par_err and speed are also checked against an oracle
computed here from the level list and the rules of the specification alone,
both in the model's held word and in the design's wd_o of the cycle after
the word's end.
"""
BUILD = {
    "toplevel": "tb_oa_word_rx",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/a429/oa_pkg.sv", "rtl/a429/oa_word_rx.sv",
                "tests/a429/a429_cfg_flat.sv", "tests/a429/tb_oa_word_rx.sv"],
    "timeout_s": 900,
}

import collections
import dataclasses
import random

import cocotb

from a429_unit import UnitBench, word_rx_idle
from model.a429_model import BAD, FILT_LEN, NULL, ONE, ZERO, ChCfg, HeldWord, WordRx, clamp

# The spec's figures, taken from its text (4.3, 4.5), not from the model.
GAP_MARGIN = {0: 120, 1: 520}     # GapMrgHs, GapMrgLs: M of the tight rule, per speed
TS_CORRECTION = 27                # C = TsSyncLatency + L
TS_MASK = (1 << 40) - 1

# Small windows, as the unit test's windows_and_timers: a bit time of about
# 100 cycles. bit_max leaves room for the 160-cycle bit time that a low-speed
# threshold above null_max + pulse needs (5 Y - 520 > 200).
PULSE = 50
NULL_MAX = 150
GAP_MIN = 400
CFG_HIGH = clamp(ChCfg(enable=1, speed=0, bit_min=80, bit_max=200, pulse_min=40, pulse_max=60,
                       null_max=NULL_MAX, gap_min=GAP_MIN, trig_en=0x3F))
CFG_LOW = dataclasses.replace(CFG_HIGH, speed=1)
# NULL that takes SYNC to GAP (null_max cycles, then one more) with room to spare.
SYNC_NULL = NULL_MAX + 20


def tight_threshold(span32, speed):
    """Smallest lead-to-lead gap the tight rule lets pass: the least bt with
    31 (bt + M) >= 5 span32."""
    return -(-5 * span32 // 31) - GAP_MARGIN[speed]


def other_band(sym):
    return ZERO if sym == ONE else ONE


class GapPlan:
    """A level list and, beside it, the expected outcome of every word,
    from the stimulus and the specification's rules only.

    The oracle keeps what the next word's gap check reads: ``ref`` is None
    when the check does not apply (ref_ok 0: after reset, enable, a change
    of speed or a word that went to SYNC), ("tight", S) after a complete
    word whose first-to-32nd leading edges are S cycles apart, ("fixed",)
    after a word cut short in RZ. Cycle numbers count from the first cycle
    after a reset, as the bench's time base does."""

    def __init__(self, cfg, seed):
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.items = []            # ("lvl", sym, cycles) | ("cfg", ChCfg) | ("reset",)
        self.expect = []           # one dict per word, in end order
        # span32 as the decoder holds it: the span of the latest word that
        # reached its 32nd leading edge, however it ended; 0 after reset
        self.span32 = 0
        self.pairs = []            # (speed, span32, threshold) of each tight T - 1 / T pair
        self.now = 0               # first cycle after the levels so far
        self.null_run = 0          # cycles of NULL at the end of the levels so far
        self.last_lead = None      # cycle of the latest leading edge
        self.ref = None
        self.need_sync_null = True  # the next word must wait for null_max of NULL
        self.last_cfg_at = None
        self.prev_end = "reset"    # how the word before the next one ended

    # -- levels
    def _lvl(self, sym, cycles):
        assert cycles >= 1
        if sym != NULL:
            assert self.null_run == 0 or self.null_run >= FILT_LEN, "NULL shorter than L"
            assert cycles >= FILT_LEN, "level shorter than L"
        self.items.append(("lvl", sym, cycles))
        self.now += cycles
        self.null_run = self.null_run + cycles if sym == NULL else 0

    def null(self, cycles):
        self._lvl(NULL, cycles)

    def set_cfg(self, cfg):
        """Adopted at the next idle cycle; placed in a NULL between words."""
        if cfg.enable != self.cfg.enable or cfg.speed != self.cfg.speed:
            # OFF, or the speed rule: SYNC follows, ref_ok clears (spec 4.4)
            self.ref = None
            self.need_sync_null = True
            self.prev_end = "enable" if cfg.speed == self.cfg.speed else "speed change"
        self.items.append(("cfg", cfg))
        self.cfg = cfg
        self.last_cfg_at = self.now

    def reset(self):
        self.items.append(("reset",))
        self.now = self.null_run = 0
        self.last_lead = None
        self.ref = None
        self.need_sync_null = True
        self.last_cfg_at = None
        self.prev_end = "reset"
        self.span32 = 0

    # -- the oracle's reading of the check (spec 4.3, 4.4 start)
    def _judge(self, lead, null_before, by_bad):
        """(gap lead to lead, rule, gap_err, over, gap less the rule's
        threshold) of a word starting in cycle ``lead``."""
        gap = None if self.last_lead is None else lead - self.last_lead
        if self.ref is None or by_bad:
            return gap, "none" if self.ref is None else "by-bad", 0, 0, None
        over = int(null_before < self.cfg.null_max)
        if self.ref[0] == "tight":
            short = 31 * (gap + GAP_MARGIN[self.cfg.speed]) < 5 * self.ref[1]
            return gap, "tight", int(short), over, gap - tight_threshold(self.ref[1],
                                                                          self.cfg.speed)
        return gap, "fixed", int(gap < self.cfg.gap_min), over, gap - self.cfg.gap_min

    def _contrast(self, gap, rule, contrast):
        """The verdict on ``gap`` of the rule a wrong decoder might apply:
        contrast "rule", the other rule (fixed instead of tight; tight on the
        span32 held, instead of fixed); contrast "speed", the tight rule with
        the other speed's margin."""
        speed = self.cfg.speed
        if contrast == "rule" and rule == "tight":
            return int(gap < self.cfg.gap_min)
        if contrast == "rule" and rule == "fixed":
            return int(31 * (gap + GAP_MARGIN[speed]) < 5 * self.span32)
        if contrast == "speed" and rule == "tight":
            return int(31 * (gap + GAP_MARGIN[1 - speed]) < 5 * self.ref[1])
        raise ValueError(f"no contrast {contrast} for rule {rule}")

    def _lead_in(self, gap, null):
        """Append the NULL before a word's first edge: given lead to lead
        (gap) or as the NULL's length (null)."""
        if gap is not None:
            extra = gap - (self.now - self.last_lead)
        else:
            extra = null - self.null_run
        assert extra >= 0, "lead-in shorter than what is already there"
        if extra:
            self.null(extra)
        null_before = self.null_run
        assert null_before >= FILT_LEN
        if self.need_sync_null:
            assert null_before >= self.cfg.null_max + 1, \
                "the word would start before GAP (in SYNC, or in RZ before the cut)"
        # the adoption comes in the marker's cycle; SYNC to GAP a few after
        assert self.last_cfg_at is None or self.now - self.last_cfg_at >= 30
        return null_before

    def word(self, case, gap=None, null=None, bits=32, bit_time=100, bit_times=None,
             end="complete", contrast=None):
        """One word of ``bits`` leading edges. end: complete (32 bits, trail of
        bit 32), cut (NULL of null_max in RZ after ``bits`` < 32 bits), stuck
        (the last pulse lasts null_max), swap (the last pulse turns into the
        other band), inv_pulse (the invalid state in the last pulse), inv_rz
        (the invalid state in the NULL after it). contrast ("rule" or
        "speed"): the gap is one the wrong rule judges otherwise (asserted)."""
        if end == "complete":
            assert bits == 32, "a complete word has 32 bits"
        elif end == "cut":
            assert bits < 32, "a word cut in RZ has fewer than 32 bits"
        times = bit_times or [bit_time] * bits
        null_before = self._lead_in(gap, null)
        lead = self.now
        gap_seen, rule, gap_err, over, to_threshold = self._judge(lead, null_before, False)
        if contrast is not None:
            other = self._contrast(gap_seen, rule, contrast)
            assert other != gap_err, (f"{case}: gap {gap_seen} gets gap_err {gap_err} from "
                                      f"the {rule} rule and from the {contrast} contrast")
        value = self.rng.getrandbits(32) & ((1 << bits) - 1)
        leads = []
        for k in range(bits):
            leads.append(self.now)
            sym = ONE if (value >> k) & 1 else ZERO
            if k < bits - 1:
                self._lvl(sym, PULSE)
                self._lvl(NULL, times[k] - PULSE)
            elif end in ("complete", "cut"):
                self._lvl(sym, PULSE)
            elif end == "stuck":
                self._lvl(sym, self.cfg.null_max + 20)
            elif end == "swap":
                self._lvl(sym, PULSE)
                self._lvl(other_band(sym), 40)
            elif end == "inv_pulse":
                self._lvl(sym, 30)
                self._lvl(BAD, 40)
            elif end == "inv_rz":
                self._lvl(sym, PULSE)
                self._lvl(NULL, 40)
                self._lvl(BAD, 40)
            else:
                raise ValueError(end)
        self.last_lead = leads[-1]
        if bits == 32:
            # span32 is taken at the 32nd leading edge, whatever follows it
            self.span32 = leads[31] - leads[0]
        self.expect.append({
            "case": case, "rule": rule, "gap": gap_seen, "null_before": null_before,
            "ts": (lead - TS_CORRECTION) & TS_MASK, "count": bits, "gap_err": gap_err,
            "over": over, "cut": int(end in ("cut", "stuck")),
            "inv": int(end in ("inv_pulse", "inv_rz")),
            "win_err": int(end in ("stuck", "swap")), "end": end, "prev_end": self.prev_end,
            "to_threshold": to_threshold, "word": value,
            # odd parity expected, judged on 32 bits only (spec 4.4)
            "par_err": int(bits == 32 and bin(value).count("1") % 2 == 0),
            "speed": self.cfg.speed})
        # a word with over is the 33rd bit on of a run of more than 32 bits
        self.prev_end = end + ("+over" if over else "")
        # what the next word's check reads
        if end == "complete":
            self.ref = ("tight", leads[31] - leads[0])
            self.need_sync_null = False
        elif end == "cut":
            self.ref = ("fixed",)
            self.need_sync_null = True       # the cut needs null_max of NULL
        else:
            self.ref = None
            self.need_sync_null = True
        return self.expect[-1]

    def bad_in_gap(self, case, null):
        """The invalid state in GAP: a word of count 0 with inv, whose start
        takes neither gap_err nor over; SYNC follows."""
        null_before = self._lead_in(None, null)
        start = self.now
        rule = self._judge(start, null_before, True)[1]
        self._lvl(BAD, 40)
        self.expect.append({
            "case": case, "rule": rule, "gap": None, "null_before": null_before,
            "ts": (start - TS_CORRECTION) & TS_MASK, "count": 0, "gap_err": 0, "over": 0,
            "cut": 0, "inv": 1, "win_err": 0, "end": "inv_gap", "prev_end": self.prev_end,
            "to_threshold": None, "word": 0, "par_err": 0, "speed": self.cfg.speed})
        self.prev_end = "inv_gap"
        self.ref = None
        self.need_sync_null = True

    def finish(self):
        self.null(SYNC_NULL + 30)


async def run_plan(bench, plan, cfg):
    """Drive the plan's levels with cfg active (a change adopted at the
    first idle cycle with change_i, as the shadow does), the packer ready at
    once, no arm; compare every output with the model in every cycle; return
    the held words in end order, as the model loads them and as the
    design's wd_o shows them in the cycle after each word's end."""
    dut = bench.dut
    model = WordRx()

    drive_idle = word_rx_idle(dut)

    def drive_constant():
        dut.cfg_i.value = cfg.flat()
        dut.pat_hit_i.value = 0
        dut.arm_start_i.value = 0
        dut.capture_i.value = 1
        dut.fire_i.value = 1

    await bench.start(drive_idle)
    drive_constant()
    pending = None
    ends = []
    design_ends = []
    loaded = False             # the model loaded a held word in the cycle before
    for item in plan.items:
        if item[0] == "cfg":
            pending = item[1]
            continue
        if item[0] == "reset":
            assert not loaded, "a word ended in the cycle before a reset"
            await bench.reset(drive_idle)
            model.reset()
            drive_constant()
            continue
        _, sym, cycles = item
        dut.sym_i.value = sym
        for _ in range(cycles):
            idle, edges = model.front(sym, cfg)
            change = int(pending is not None and bool(idle))
            ready = model.valid
            # the time base counts the cycles since the (last) reset
            ts = bench.cycle
            dut.ts_i.value = ts
            dut.change_i.value = change
            dut.ready_i.value = ready
            await bench.cycle_end()
            got = (int(dut.idle_o.value), int(dut.word_o.value), int(dut.hit_o.value),
                   int(dut.inflight_o.value), int(dut.valid_o.value),
                   HeldWord.unpack(int(dut.wd_o.value)))
            state = model.state
            out = model.back(sym, cfg, edges, 0, ts, 0, 1, 1, ready)
            want = (idle, out["word"], out["hit"], out["inflight"], out["valid"], out["wd"])
            assert got == want, (f"cycle {bench.cycle} (state {state}, sym {sym}): "
                                 f"idle/word/hit/inflight/valid/wd {got}, model {want}")
            if loaded:
                design_ends.append(got[5])
            loaded = out.get("new_wd") is not None
            if loaded:
                ends.append(out["new_wd"])
            await bench.next_cycle()
            if change:
                cfg = pending
                pending = None
                dut.cfg_i.value = cfg.flat()
    assert pending is None, "a change was never adopted"
    assert not loaded, "a word ended in the last cycle"
    return ends, design_ends


def check_words(bench, plan, ends, design_ends):
    """Each held word against the oracle: the model's (``ends``) and the
    design's wd_o in the cycle after the word's end (``design_ends``)."""
    for source, words in (("model", ends), ("design", design_ends)):
        assert len(words) == len(plan.expect), \
            f"{source}: {len(words)} words ended, {len(plan.expect)} sent"
        for n, (wd, want) in enumerate(zip(words, plan.expect)):
            got = {key: getattr(wd, key) for key in
                   ("ts", "count", "gap_err", "over", "cut", "inv", "win_err", "word",
                    "par_err", "speed")}
            expected = {key: want[key] for key in got}
            assert got == expected, (f"{source}, word {n} ({want['case']}, rule "
                                     f"{want['rule']}, gap {want['gap']}, NULL before "
                                     f"{want['null_before']}): {got}, expected {expected}")
    ended = collections.Counter(want["end"] for want in plan.expect)
    for key in sorted(ended):
        bench.log.info("words ending %-10s %d", key, ended[key])
    checks = collections.Counter(
        (want["prev_end"], want["rule"], want["gap_err"], want["over"]) for want in plan.expect)
    for (prev_end, rule, gap_err, over), number in sorted(checks.items()):
        bench.log.info("after %-13s rule %-6s gap_err %d over %d: %d", prev_end, rule, gap_err,
                       over, number)
    bench.log.info("words: %d in all", len(plan.expect))


def span_times(span):
    """32 bit times whose first 31 (the ones span32 measures) add up to
    span: span // 31 each, one cycle more in the last span mod 31 of them;
    the 32nd, which span32 does not measure, at span // 31."""
    base, extra = divmod(span, 31)
    return [base] * (31 - extra) + [base + 1] * extra + [base]


def threshold_pair(plan, case, bit_times, next_bit_times, contrast_below=None):
    """Gaps one below and at the tight threshold of the complete word just
    sent, whose bit times were bit_times: the T - 1 word repeats them, so
    that the T word is judged against the same span32; the T word has
    next_bit_times. Both NULLs are of null_max or more (no over), so that
    only the gap rule decides. contrast_below: the T - 1 word's contrast."""
    speed = plan.cfg.speed
    span32 = sum(bit_times[:31])
    assert plan.ref == ("tight", span32), f"{case}: the word before is not of span {span32}"
    threshold = tight_threshold(span32, speed)
    below = plan.word(f"{case}: tight T - 1", gap=threshold - 1, bit_times=bit_times,
                      contrast=contrast_below)
    at = plan.word(f"{case}: tight T", gap=threshold, bit_times=next_bit_times)
    assert (below["gap_err"], below["over"], at["gap_err"], at["over"]) == (1, 0, 0, 0), case
    plan.pairs.append((speed, span32, threshold))
    return threshold


def assert_off_by_one_pinned(plan, speed):
    """A span32 one cycle short, and one a cycle long, each move the
    threshold of at least one T - 1 / T pair at this speed, whose words then
    catch it: the T - 1 word would pass, or the T word be flagged."""
    pairs = [(span, threshold) for pair_speed, span, threshold in plan.pairs
             if pair_speed == speed]
    for error in (-1, 1):
        assert any(tight_threshold(span + error, speed) != threshold
                   for span, threshold in pairs), f"span32 {error:+d} is not caught"


def high_speed_plan():
    """High speed: a cut word right after reset; tight thresholds after
    complete words of four bit times, at spans with 5 S mod 31 of 0, 1, 5,
    15 and 30; over; every cut count against a stale span32 whose tight threshold lies
    above and below gap_min; every way to SYNC; a disable; a reset in
    operation."""
    plan = GapPlan(CFG_HIGH, "word_rx_gap_high_words")
    speed = CFG_HIGH.speed

    # -- right after reset: span32 never measured, the fixed rule after a cut
    plan.word("first word after reset, cut in RZ at 8", null=300, bits=8, end="cut")
    plan.word("after cut 8: fixed gap_min - 1", gap=GAP_MIN - 1, bits=1, end="cut")
    plan.word("after cut 1: fixed gap_min", gap=GAP_MIN, bits=2, end="cut")
    # 300 is flagged by the fixed rule; a tight rule on a span32 of 0 never flags
    plan.word("after cut 2: fixed, below gap_min", gap=300, bits=31, end="cut", contrast="rule")
    plan.word("after cut 31: fixed gap_min", gap=GAP_MIN)

    # -- tight rule after complete words. The threshold is ceil(5 S / 31) - M;
    #    with r = 5 S mod 31, a span32 one cycle short moves it only for r in
    #    1..5, one cycle long only for r = 0 or r in 27..30. So the spans are
    #    31 Y (r 0), 3103 (r 15: 5 S / 31 not an integer, the comparison
    #    exact), 3101 (r 5), 3125 (r 1) and 3106 (r 30)
    assert [5 * span % 31 for span in (3100, 3103, 3101, 3125, 3106)] == [0, 15, 5, 1, 30]
    y_100 = [100] * 32
    t_100 = threshold_pair(plan, "after Y 100", y_100, y_100)
    assert t_100 < GAP_MIN
    # a gap only the fixed rule would flag
    jitter = [100] * 9 + [103] + [100] * 22
    plan.word("after Y 100: gap in [T, gap_min)", gap=(t_100 + GAP_MIN) // 2, bit_times=jitter,
              contrast="rule")
    t_jit = tight_threshold(sum(jitter[:31]), speed)
    assert sum(jitter[:31]) == 3103 and t_jit == t_100 + 1
    threshold_pair(plan, "after S 3103", jitter, [115] * 32)
    t_115 = tight_threshold(31 * 115, speed)
    assert t_115 > GAP_MIN
    # T - 1 above gap_min: a gap only the tight rule flags
    threshold_pair(plan, "after Y 115 (above gap_min)", [115] * 32, [160] * 32,
                   contrast_below="rule")
    t_160 = threshold_pair(plan, "after Y 160", [160] * 32, y_100)
    # the spans that a span32 off by one cycle rounds otherwise; the last T
    # word is of Y 100, the reference of the over words below
    plan.word("reference S 3101 (5 S mod 31 = 5)", gap=GAP_MIN + 200,
              bit_times=span_times(3101))
    assert threshold_pair(plan, "after S 3101", span_times(3101), span_times(3125)) == 381
    threshold_pair(plan, "after S 3125 (5 S mod 31 = 1)", span_times(3125), span_times(3106))
    threshold_pair(plan, "after S 3106 (5 S mod 31 = 30)", span_times(3106), y_100)
    assert_off_by_one_pinned(plan, speed)

    # -- over: the next lead within null_max of bit 32's pulse (and at it)
    plan.word("after Y 100: NULL null_max - 1 (over)", null=NULL_MAX - 1)
    plan.word("after Y 100: NULL null_max (no over)", null=NULL_MAX)
    # -- more than 32 bits: a 33rd bit at the bit time after a complete word
    #    of Y 100 starts a word with over (and gap_err: one bit time). Going
    #    on to 64 bits, that word is complete and leaves the tight rule on its
    #    own span32; stopping after the 33rd, it is a word of 1 cut in RZ and
    #    leaves the fixed rule, whatever the span32 before it
    for run_y, next_gap, contrast in ((115, t_115 - 1, "rule"), (115, t_115, None),
                                      (100, (t_100 + GAP_MIN) // 2, "rule")):
        plan.word(f"after Y 100: 33rd bit, 64 bits in all (Y {run_y})", null=100 - PULSE,
                  bit_time=run_y)
        plan.word(f"after the 64-bit run (Y {run_y}): tight, gap {next_gap}", gap=next_gap,
                  contrast=contrast)
    for ref_y, next_gap, contrast in ((100, GAP_MIN - 1, "rule"), (100, GAP_MIN, None),
                                      (100, (t_100 + GAP_MIN) // 2, "rule"),
                                      (115, (GAP_MIN + t_115) // 2, "rule")):
        plan.word(f"reference Y {ref_y} for a 33rd bit", gap=GAP_MIN + 200, bit_time=ref_y)
        plan.word(f"after Y {ref_y}: 33rd bit, then stop", null=100 - PULSE, bits=1, end="cut")
        plan.word(f"after the 33rd bit cut (stale Y {ref_y}): fixed, gap {next_gap}",
                  gap=next_gap, contrast=contrast)

    # -- a cut word after a complete word: fixed rule against a stale span32
    #    whose tight threshold is above gap_min (Y 115) or below it (Y 100);
    #    the other-rule gap would be flagged only by the tight rule, or only
    #    by the fixed one
    for ref_y, other in ((115, (GAP_MIN + t_115) // 2), (100, (t_100 + GAP_MIN) // 2)):
        plan.word(f"reference Y {ref_y} for the cut words", gap=GAP_MIN + 200,
                  bit_time=ref_y)
        # the first cut word's own gap: tight, passes
        gap, contrast = GAP_MIN + 200, None
        for bits in (1, 2, 8, 31):
            for next_gap in (GAP_MIN - 1, GAP_MIN, other):
                plan.word(f"cut {bits} after Y {ref_y}", gap=gap, bits=bits, end="cut",
                          contrast=contrast)
                gap, contrast = next_gap, ("rule" if next_gap == other else None)
        plan.word(f"after cut 31 (stale Y {ref_y}): fixed", gap=gap, contrast=contrast)

    # -- ways to SYNC: the next word's gap would be flagged by either rule
    #    (bt under both thresholds), yet no check applies
    sync_cases = (("stuck band at bit 5", 5, "stuck"), ("stuck band at bit 32", 32, "stuck"),
                  ("swap at bit 3", 3, "swap"), ("swap at bit 32", 32, "swap"),
                  ("invalid in PULSE at bit 7", 7, "inv_pulse"),
                  ("invalid in PULSE at bit 32", 32, "inv_pulse"),
                  ("invalid in RZ after bit 10", 10, "inv_rz"),
                  ("invalid in RZ after bit 31", 31, "inv_rz"))
    for case, bits, end in sync_cases:
        # the word's own gap is checked (tight, flagged) before it goes to SYNC
        plan.word(case, gap=t_100 - 1, bits=bits, end=end)
        assert plan.word(f"after {case}", null=SYNC_NULL)["gap"] < t_100
    plan.word("before a cut and an invalid state in RZ", gap=t_100)
    plan.word("cut 4 before an invalid state in RZ", gap=t_100, bits=4, end="cut")
    plan.word("invalid in RZ after a cut word", gap=GAP_MIN - 1, bits=2, end="inv_rz")
    assert plan.word("after invalid in RZ (after a cut)", null=SYNC_NULL)["gap"] < t_100
    # the invalid state in GAP within null_max of bit 32: no gap_err, no over
    plan.bad_in_gap("invalid in GAP after a complete word", null=60)
    assert plan.word("after invalid in GAP", null=SYNC_NULL)["gap"] < t_100
    plan.word("after the first word after SYNC: tight T - 1", gap=t_100 - 1)

    # -- disable and enable between words: the first word after enable
    plan.null(60)
    plan.set_cfg(dataclasses.replace(CFG_HIGH, enable=0))
    plan.null(100)
    plan.set_cfg(CFG_HIGH)
    plan.null(60)
    assert plan.word("first word after enable", null=plan.null_run)["gap"] < t_100
    plan.word("after the first word after enable: tight T - 1", gap=t_100 - 1, bit_time=160)

    # -- reset in operation after a word with a large span32 (tight threshold
    #    above gap_min): after reset the cut word leaves the fixed rule
    plan.null(200)
    plan.reset()
    plan.word("first word after reset in operation, cut at 8", null=SYNC_NULL, bits=8,
              end="cut")
    plan.word("after reset and cut 8: fixed, in [gap_min, T_160)", gap=(GAP_MIN + t_160) // 2,
              bits=8, end="cut")
    plan.word("after reset and cut 8: fixed gap_min - 1", gap=GAP_MIN - 1)
    plan.finish()
    return plan


def low_speed_plan():
    """Low speed (margin GapMrgLs): tight thresholds at spans with 5 S mod
    31 of 0, 1, 5 and 30, the fixed threshold and over; a change of speed in
    each direction, after a complete and after a cut word: the first word
    after it is not checked, and the words after it are judged with the new
    speed's margin."""
    plan = GapPlan(CFG_LOW, "word_rx_gap_low_words")
    y_160 = [160] * 32
    t_low = tight_threshold(31 * 160, 1)
    t_high = tight_threshold(31 * 160, 0)
    # the T - 1 gap's NULL lasts null_max or more: no over (5 Y - 520 > 200)
    assert t_low - 1 - PULSE >= NULL_MAX and t_low < GAP_MIN < t_high
    plan.word("first word at low speed", null=300, bit_time=160)
    threshold_pair(plan, "low, after Y 160", y_160, y_160)
    # 5 S mod 31 of 5, 1 and 30 (as at high speed); the last T word is of Y 160
    assert [5 * span % 31 for span in (4961, 4985, 4966)] == [5, 1, 30]
    plan.word("low, reference S 4961 (5 S mod 31 = 5)", gap=GAP_MIN + 200,
              bit_times=span_times(4961))
    threshold_pair(plan, "low, after S 4961", span_times(4961), span_times(4985))
    threshold_pair(plan, "low, after S 4985 (5 S mod 31 = 1)", span_times(4985),
                   span_times(4966))
    threshold_pair(plan, "low, after S 4966 (5 S mod 31 = 30)", span_times(4966), y_160)
    assert_off_by_one_pinned(plan, 1)
    plan.word("low, after Y 160: gap in [T, gap_min)", gap=(t_low + GAP_MIN) // 2, bit_time=160,
              contrast="rule")
    # a gap the high-speed margin would flag and the low-speed one does not
    plan.word("low, after Y 160: gap in [T_low, T_high)", gap=(t_low + t_high) // 2,
              bit_time=160, contrast="speed")
    plan.word("low, after Y 160: over", null=NULL_MAX - 1, bit_time=160)
    plan.word("low, after over word: cut 8", gap=t_low, bits=8, bit_time=160, end="cut")
    plan.word("low, after cut 8: fixed gap_min - 1", gap=GAP_MIN - 1, bits=31, bit_time=160,
              end="cut")
    plan.word("low, after cut 31: fixed gap_min", gap=GAP_MIN, bit_time=160)

    # -- low to high after a complete word: bt under both high-speed thresholds
    plan.null(200)
    plan.set_cfg(CFG_HIGH)
    plan.null(100)
    assert plan.word("first word after low to high", null=plan.null_run,
                     bit_time=160)["gap"] < GAP_MIN
    threshold_pair(plan, "high, after Y 160", y_160, y_160)
    plan.word("high, after Y 160: gap in [T_low, T_high)", gap=(t_low + t_high) // 2,
              bit_time=160, contrast="speed")
    plan.word("high, cut 2", gap=t_high, bits=2, end="cut")

    # -- high to low after a cut word: bt under gap_min
    plan.null(200)
    plan.set_cfg(CFG_LOW)
    plan.null(50)
    assert plan.word("first word after high to low (after a cut)", null=plan.null_run,
                     bit_time=160)["gap"] < GAP_MIN
    plan.word("low, after the first word: tight T - 1", gap=t_low - 1, bit_time=160)
    plan.finish()
    return plan


def cover(bench, plan):
    """Cover points of the test plan (spec 13) this plan reached, from the
    oracle's expectations, which check_words has matched."""
    seen = set()
    for want in plan.expect:
        if want["to_threshold"] in (-1, 0):
            seen.add((want["rule"], want["to_threshold"], want["gap_err"]))
        if want["rule"] == "none" and want["gap"] is not None:
            seen.add("unchecked gap")
        if want["over"]:
            seen.add("over")
    if {("tight", -1, 1), ("tight", 0, 0), ("fixed", -1, 1), ("fixed", 0, 0)} <= seen:
        bench.cover("cp_gap_threshold")
    if "unchecked gap" in seen:
        bench.cover("cp_gap_first_word")
    if "over" in seen:
        bench.cover("cp_over")


@cocotb.test()
async def gap_reference_high_speed(dut):
    """high_speed_plan's words, against the model and the oracle."""
    bench = UnitBench(dut, "word_rx_gap_high")
    plan = high_speed_plan()
    ends, design_ends = await run_plan(bench, plan, CFG_HIGH)
    check_words(bench, plan, ends, design_ends)
    cover(bench, plan)


@cocotb.test()
async def gap_reference_low_speed_and_speed_change(dut):
    """low_speed_plan's words, against the model and the oracle."""
    bench = UnitBench(dut, "word_rx_gap_low")
    plan = low_speed_plan()
    ends, design_ends = await run_plan(bench, plan, CFG_LOW)
    check_words(bench, plan, ends, design_ends)
    cover(bench, plan)
