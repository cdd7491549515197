"""odeon_a429 top level, one short high-speed capture at N_CH 4: the
decoder's held word and its hand-off to the packer (doc/odeon_a429.rst
sections 4.4, 4.6, 4.7, 5.1, 6 and 7), seen at the ports. Every channel
ends words in every way a word can end: complete (with good and with bad
parity), cut in RZ after 1, 8 and 31 bits, a band-to-band swap, a stuck
band, the invalid state in GAP, in RZ and inside a pulse; all four
channels then end words in the same cycle (the same pin times), then on
successive cycles, among them words of 32 bits with bad parity ended by a
stuck bit 32 and by the invalid state inside bit 32's pulse; the lines
idle between words; the memory stalls its ready signals at random
throughout. Memory and trig_o equal the model; beside it, the independent
check from the driver's words: per channel the items in memory are
exactly the items the sent words give under section 4.4's rows, in send
order, each once, with its timestamp, count, word bits below the count,
flags (section 4.6) and hit (section 5.1: channel 0's pattern, channel
1's parity trigger), and nothing else.
"""
BUILD = {
    "toplevel": "tb_odeon_a429",
    "sources": ["rtl/a429/odeon_a429.f", "tests/a429/a429_cfg_flat.sv",
                "tests/a429/tb_odeon_a429.sv"],
    "timeout_s": 900,
}

import random
from types import SimpleNamespace

import cocotb

import a429_line
from a429_bench import A429Bench, N_CH, PERIOD_NS, split
from a429_line import HIGH, Fault
from a429_session import capture, channels
from common.axi_stalls import stall_gen
from model.a429_model import C_LAT, DEFAULTS, SPEED_HIGH, TE_PAR

FLAG_NAMES = ("par_err", "gap_err", "win_err", "cut", "over", "inv")
NULL_MAX_NS = DEFAULTS[SPEED_HIGH]["null_max"] * PERIOD_NS
# A stuck band lasts null_max and 200 cycles more: the PULSE timer row acts
# inside it.
STUCK_NS = NULL_MAX_NS + 200 * PERIOD_NS
# NULL laid after a broken word: SYNC needs null_max of NULL before GAP
# (section 4.4), and the next word must start in GAP; three times null_max
# also keeps the next word clear of the gap and over checks.
RESYNC_NS = 3 * NULL_MAX_NS
# The invalid state: in RZ for 2 us (at least L cycles of NULL on either
# side at every legal pulse width), in the gap for 10 us, and inside a
# pulse as a 1 us pulse on the other band's input, 1.5 us after the edge.
INV_RZ_NS = 2_000
INV_GAP_NS = 10_000
INV_BAND_AT_NS, INV_BAND_NS = 1_500, 1_000
# Before the aligned parts: every channel idle, in GAP.
ALIGN_NS = 2 * NULL_MAX_NS
# The channel whose parity trigger is on: its words with par_err hit
# (section 5.1), whatever ends them; on the other channels par_err alone
# is no hit.
PAR_CH = 1


def low_bits(word, count):
    return word & ((1 << count) - 1)


def parity_wrong(word):
    return int(not a429_line.parity_ok(word))


def expected(kind, t_ns, count, word, **flags):
    """One item as the spec's rows give it: the word's first level change
    at the pin, its count, the bits below the count, the flags of 4.6."""
    marks = {name: flags.get(name, 0) for name in FLAG_NAMES}
    if count == 32:
        # par_err is judged in the end cycle of every word of 32 bits
        marks["par_err"] = parity_wrong(word)
    return SimpleNamespace(kind=kind, t_ns=t_ns, count=count, word=low_bits(word, count),
                           flags=marks)


# End kinds by the complete row: GAP follows, no resynchronization.
COMPLETE = ("complete", "bad_parity")


def fault_of(kind, bit, word):
    if kind == "bad_parity":
        # a complete word, bit 32 inverted by the driver
        return Fault(kind="parity")
    if kind == "cut":
        return Fault(kind="cut", bit=bit)
    if kind == "swap":
        return Fault(kind="swap", bit=bit)
    if kind == "stuck":
        return Fault(kind="stuck", bit=bit, value=STUCK_NS)
    if kind == "inv_rz":
        return Fault(kind="inv_rz", bit=bit, value=INV_RZ_NS)
    if kind == "inv_band":
        # the other input of the pulse's band goes high too: band to BAD
        other = "lo" if (word >> bit) & 1 else "hi"
        return Fault(kind="glitch", value=INV_BAND_NS, line=other,
                     at=[(bit, INV_BAND_AT_NS)])
    if kind == "inv_gap":
        return Fault(kind="inv_gap", value=INV_GAP_NS)
    assert kind == "complete", f"bench: no end kind {kind}"
    return None


def items_of(kind, bit, sent, line):
    """The items a sent word gives (section 4.4): a word that starts at a
    leading edge is named by its first pulse; the invalid state in the gap
    is a word of its own, of count 0, named by its first BAD level."""
    t0, word = sent.pulse_starts[0], sent.word
    if kind in COMPLETE:
        # complete row; sent.word is the word as sent, its bit 32 inverted
        # for a bad parity
        return [expected(kind, t0, 32, word)]
    if kind == "cut":
        # RZ timer row: count = the bits sent, cut
        return [expected(f"cut_{bit}", t0, bit, word, cut=1)]
    if kind == "swap":
        # PULSE swap row: the swapped bit was stored at its leading edge
        return [expected(f"swap_{bit}", t0, bit + 1, word, win_err=1)]
    if kind == "stuck":
        # PULSE timer row: win and cut
        return [expected(f"stuck_{bit}", t0, bit + 1, word, win_err=1, cut=1)]
    if kind in ("inv_rz", "inv_band"):
        # RZ or PULSE bad row; the word ends as the symbol leaves BAD
        return [expected(f"{kind}_{bit}", t0, bit + 1, word, inv=1)]
    assert kind == "inv_gap"
    t_bad = next(t for t, level in line.events
                 if t > sent.t_last_end and level == a429_line.BOTH)
    return [expected("complete", t0, 32, word), expected("inv_gap", t_bad, 0, 0, inv=1)]


def emit(line, plan, kind, bit=0, bad_parity=False, **timing):
    """One word of the given end kind on ``line``, its bit 32 the wrong
    parity with ``bad_parity``; a broken word (one that leads to SYNC or is
    cut) is followed by RESYNC_NS of NULL."""
    word = a429_line.random_word(line.rng, bad_parity=bad_parity)
    gap = timing.pop("gap_bits", a429_line.GAP_MIN_BITS)
    sent = line.word(word, HIGH, fault=fault_of(kind, bit, word), gap_bits=gap, **timing)
    if kind not in COMPLETE:
        line.null(RESYNC_NS)
    plan[line.channel].extend(items_of(kind, bit, sent, line))
    return sent


def align(lines, offset_ns):
    """NULL on every line up to a common time, channel c then offset_ns x c
    later."""
    t_common = max(line.t for line in lines) + ALIGN_NS
    for line in lines:
        line.null(t_common + offset_ns * line.channel - line.t)


# Exact timing for the aligned parts: the same rate, pulse width and gap on
# every channel, so that their levels change at the same instants.
EXACT = {"rate": a429_line.HS_NOMINAL, "x_frac": 0.5, "gap_bits": 4}
# (end kind, bit, channels whose word has bad parity) of the aligned parts:
# ends by the complete row, by the swap row, by a timer row in RZ and in
# PULSE (count 32: a stuck bit 32), by the bad row in RZ and inside bit
# 32's pulse (count 32). A word of 32 bits is judged for parity whatever
# ends it (sections 4.4, 4.6): the two broken ones of count 32 have bad
# parity on two channels (PAR_CH among them, where par_err hits) and good
# parity on the others; parity changes no level's time, so the words
# still end in the same cycles.
SAME_CYCLE = [("complete", 0, ()), ("swap", 20, ()), ("cut", 8, ()), ("stuck", 31, (1, 2))]
SUCCESSIVE = [("complete", 0, ()), ("inv_rz", 5, ()), ("inv_band", 31, (0, 1)), ("cut", 1, ())]


@cocotb.test()
async def held_word_ends(dut):
    bench = A429Bench(dut, "held_word_ends")
    await bench.start()
    chans = channels(HIGH)
    # mask 0: every word of channel 0 that ends with 32 bits hits (section
    # 5.2); the first one fires the capture, so every item is written
    chans[0].pat_en = 1
    # channel PAR_CH hits on par_err only; no other trigger is on anywhere
    chans[PAR_CH].trig_en = TE_PAR
    plan = {c: [] for c in range(N_CH)}
    aligned = {"same": [], "successive": []}

    def fill(lines):
        for line in lines:
            rng = line.rng
            free = [("cut", 1), ("cut", 8), ("cut", 31), ("swap", rng.randrange(32)),
                    ("stuck", rng.randrange(32)), ("inv_rz", rng.randrange(31)),
                    ("inv_band", rng.randrange(32)), ("inv_gap", 0), ("complete", 0),
                    ("bad_parity", 0)]
            rng.shuffle(free)
            idle_at = rng.randrange(len(free))
            # a complete word first: channel 0's fires the capture
            emit(line, plan, "complete", y_jitter=a429_line.Y_TOL)
            for index, (kind, bit) in enumerate(free):
                if index == idle_at:
                    # an idle line: nothing may be stored for it
                    line.null(rng.randrange(100_000, 200_000))
                emit(line, plan, kind, bit, y_jitter=a429_line.Y_TOL,
                     gap_bits=rng.uniform(4, 6))
        align(lines, 0)
        for kind, bit, bad in SAME_CYCLE:
            aligned["same"].append([emit(line, plan, kind, bit, line.channel in bad, **EXACT)
                                    for line in lines])
        align(lines, PERIOD_NS)
        for kind, bit, bad in SUCCESSIVE:
            aligned["successive"].append([emit(line, plan, kind, bit, line.channel in bad,
                                               **EXACT)
                                          for line in lines])

    # the stalls draw every cycle: from their own generator, so that the
    # words (drawn from bench.rng) do not depend on cycle counts
    stall_rng = random.Random("held_word_ends stalls")
    bench.stalls(stall_gen(stall_rng, 0.3), stall_gen(stall_rng, 0.3),
                 stall_gen(stall_rng, 0.3))
    chain, records, lines = await capture(bench, chans, fill)

    # the stimulus did what the test says: the aligned words end in one
    # cycle on every channel, or channel c's c cycles after channel 0's
    ends = {}
    for word in chain.words:
        ends.setdefault(word.channel, {})[word.start_cycle] = word.end_cycle
    for part, step in (("same", 0), ("successive", 1)):
        for sents in aligned[part]:
            # a word's start cycle is C cycles after its first edge's sample (4.5)
            starts = [bench.sample_cycle(bench.pin_ps(s.pulse_starts[0])) + C_LAT
                      for s in sents]
            cycles = [ends[c].get(starts[c]) for c in range(N_CH)]
            assert None not in cycles and all(cycles[c] == cycles[0] + step * c
                                              for c in range(N_CH)), \
                f"bench: {part} words end in cycles {cycles}"

    # and every channel sent its bad parities: the complete word of its
    # free list and the aligned words of count 32 listed for it
    for c in range(N_CH):
        sent_bad = sorted(item.kind for item in plan[c] if item.flags["par_err"])
        listed = sorted(["bad_parity"] + [f"{kind}_{bit}" for kind, bit, bad
                                          in SAME_CYCLE + SUCCESSIVE if c in bad])
        assert sent_bad == listed, f"bench: channel {c} sent bad parity in {sent_bad}"

    # the independent check
    arm = bench.last_arm(chain)

    stored = {c: [] for c in range(N_CH)}
    for head, data, _, _ in split(records):
        stored[head.channel].append((head, data))
    for c in range(N_CH):
        want, got = plan[c], stored[c]
        for index, (item, (head, data)) in enumerate(zip(want, got)):
            # channel 0's pattern hits on every word of 32 bits whatever its
            # flags, channel PAR_CH's parity trigger on every word with
            # par_err, nothing else hits (5.1); trig_count 0 makes every
            # event fire, so each hit is a trigger (doc/spec.rst 5.3); nothing
            # is dropped
            hit = int((c == 0 and item.count == 32)
                      or (c == PAR_CH and item.flags["par_err"] == 1))
            exp = (bench.ts_of(item.t_ns, arm), SPEED_HIGH, item.count, item.word, item.flags,
                   hit, hit, 0, 0)
            have = (head.ts, head.speed, data.count, data.word,
                    {name: getattr(head, name) for name in FLAG_NAMES}, head.hit,
                    head.trigger, head.lost, head.lost_count)
            assert have == exp, \
                (f"channel {c}, item {index} ({item.kind}): memory {have}, "
                 f"expected {exp} (ts, speed, count, word, flags, hit, trigger, lost, "
                 f"lost_count)")
        assert len(got) == len(want), \
            (f"channel {c}: {len(got)} items in memory, {len(want)} sent "
             f"(kinds sent: {[item.kind for item in want]})")
    dut._log.info("%d items checked against the words sent",
                  sum(len(items) for items in plan.values()))
