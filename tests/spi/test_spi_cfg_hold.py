"""A changing adoption waits while a line filter holds a line change
(doc/odeon_spi.rst 2.2): filter_len applied while a transfer's chip-select
assertion, first sampling edge and data changes are inside the filters.
Memory, trig_o and stray_cnt_o against the model over the whole run; read
from the spec directly: every word equals the word sent, and every
timestamp is exact (the cycle at whose end sclk_i was first sampled at the
level of the word's first sampling edge, counted from the arm).
"""
BUILD = {
    "toplevel": "tb_odeon_spi",
    "sources": ["rtl/spi/odeon_spi.f", "tests/spi/spi_cfg_flat.sv", "tests/spi/tb_odeon_spi.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles

from spi_bench import (BusCfg, GlbCfg, SpiBench, SpiRecord, mode0_transfer, sample_cycle,
                       split_words, word_value)
from model.spi_model import REC_BOTH, REC_MISO, SCLK

PERIOD_NS = 20
# spec 8: the synchronizer's sampling window and clock jitter
MARGIN_NS = 2
# spec 3.1: a line change first sampled at the end of cycle s is on the
# synchronized line in cycle s + 2
SYNC_LATENCY = 2


def edge_ns(bench, k):
    return round(bench.edge_ps(k) / 1000)


def phase_ns(filter_len, extra):
    """An SCLK phase legal at this filter length (spec 8: H = max(2, L + 1) T)."""
    return max(2, filter_len + 1) * PERIOD_NS + extra


def skew_range(half):
    """Legal clock-to-data skew for a phase of half ns (spec 8), both ends in."""
    return -(half - PERIOD_NS - MARGIN_NS), half - MARGIN_NS


def memory_records(bench, glb):
    dut = bench.dut
    return [SpiRecord.unpack(r) for r in bench.memory_records(
        glb.ring_base, glb.ring_size, int(dut.wr_ptr_o.value), int(dut.wrap_o.value))]


def check_against_model(bench, glb):
    """The one capture's memory, trig_o, stray_cnt_o and the AXI protocol
    against the model; returns the prediction."""
    pred = bench.predict()
    assert len(pred.sessions) == 1, f"{len(pred.sessions)} captures in the model"
    bench.check_session(pred.sessions[0], glb)
    bench.check_trig(pred)
    bench.check_stray(pred)
    bench.check_axi()
    return pred


def held_adoptions(pred):
    """Cycles in which a changing apply was pending at the decoder's idle
    point but held by a line change inside a filter."""
    return [n for n, out in enumerate(pred.outs) if out["held_change"]]


@cocotb.test()
async def test_shrink_inside_filter(dut):
    """filter_len 3 -> 2 applied while the chip-select assertion is inside
    the filter: mode 0, width 4, MSB first, MISO records only, a pattern
    matching every word; MISO 0101 with SCLK phases of 4 clocks and each
    MISO change 2.9 clocks before its launch edge (legal at lengths 3 and 2,
    spec 8). Chip select first sampled low at the end of cycle s, the first
    sampling edge at the end of s + 1, MISO's change to bit 1 at the end of
    s + 2, the apply in s + 3: the change waits until nothing is inside a
    filter after the release, the word is 0x5 with an exact timestamp. A
    second transfer (0xA) runs under length 2. Cover point:
    cp_cfg_hold_filter."""
    bench = SpiBench(dut, "spi-cfg-hold-shrink")
    await bench.start()
    glb = GlbCfg(ring_base=0x3800_0000, ring_size=1 << 16, pre_depth=32, flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 12)
    width = 4
    common = dict(enable=1, mode=0, width=width, lsb_first=0, rec_lines=REC_MISO, pat_len=1)
    await bench.apply(BusCfg(filter_len=3, **common), glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    arm_cycle = bench.arm_log[-1][0]
    await ClockCycles(dut.clk_i, 30)
    half = 4 * PERIOD_NS
    skew = -58        # 2.9 clocks before the launch edge, the legal limit at this phase
    assert skew_range(half)[0] <= skew, "bench: the skew is outside spec 8"
    s = bench.cycle_now() + 10
    wave = bench.wave(0)
    miso = [[0, 1, 0, 1], [1, 0, 1, 0]]
    mosi = [[0] * width, [0] * width]
    # chip-select setup 29 ns (spec 8: at least T + m)
    t_cs = edge_ns(bench, s) + 3
    samples1, t_rel1 = mode0_transfer(wave, t_cs, edge_ns(bench, s + 1) + 12, half, mosi[0],
                                      miso[0], skew=skew)
    assert sample_cycle(bench, t_cs) == s
    assert sample_cycle(bench, samples1[0]) == s + 1
    assert sample_cycle(bench, samples1[1] - half + skew) == s + 2
    t_cs2 = t_rel1 + 400
    samples2, t_rel2 = mode0_transfer(wave, t_cs2, t_cs2 + half + 7, half, mosi[1], miso[1],
                                      skew=skew)
    wave.t = t_rel2 + 400
    task = cocotb.start_soon(bench.play(wave))
    await bench.apply_in(s + 3, BusCfg(filter_len=2, **common), glb)
    await task
    await ClockCycles(dut.clk_i, 40)
    await bench.disarm_and_drain()
    records = memory_records(bench, glb)
    for r in records:
        bench.log.info("memory %s", r)
    got = [(r.line, r.data, r.ts) for r in records]
    want = [(1, word_value(miso[i], 0, width), sample_cycle(bench, first) - (arm_cycle + 1))
            for i, first in enumerate((samples1[0], samples2[0]))]
    assert got == want, f"memory (line, data, ts) {got}, sent {want}"
    pred = check_against_model(bench, glb)
    # the change waits for the cycle after the release cycle: the release
    # shows on the conditioned chip select 2 + 3 cycles after it is sampled
    release_seen = sample_cycle(bench, t_rel1) + SYNC_LATENCY + 3
    changes = [n for n, out in enumerate(pred.outs) if out["change"] and n > s + 3]
    assert changes and changes[0] == release_seen + 1, \
        f"model: change in cycles {changes}, the release shows in {release_seen}"
    assert held_adoptions(pred), "the apply was never held by a filter"
    bench.cover("cp_cfg_hold_filter")


def transfer_bits(rng, width, words):
    return [[rng.randrange(2) for _ in range(width * words)] for _ in range(2)]


async def placement_case(bench, glb, len_old, len_new, mode, width, lsb_first, offset):
    """Under len_old a transfer of two words, then len_new applied in cycle
    c + offset, c the cycle at whose end the next transfer's chip-select
    assertion is first sampled; that transfer (two words) and one more
    follow. Phases and skews legal at both lengths. Returns the words sent
    as (first sampling edge time, mosi value, miso value)."""
    dut, rng = bench.dut, bench.rng
    old = BusCfg(enable=1, mode=mode, width=width, lsb_first=lsb_first, filter_len=len_old,
                 rec_lines=REC_BOTH, trig_word_n=1)
    new = BusCfg(enable=1, mode=mode, width=width, lsb_first=lsb_first, filter_len=len_new,
                 rec_lines=REC_BOTH, trig_word_n=1)
    # the clock to this mode's idle level (a stray edge at most), then len_old
    wave = bench.wave(20)
    wave.set(wave.t, SCLK, mode >> 1)
    wave.idle(40)
    await bench.play(wave)
    await bench.apply(old, glb)
    await ClockCycles(dut.clk_i, 2 * max(len_old, len_new) + 8)
    # a multiple of 10 ns, so that the wave can keep every change off the clock edges
    half = phase_ns(max(len_old, len_new), rng.choice((10, 20, 30)))
    low, high = skew_range(half)
    wave = bench.wave(40)
    sent = []
    gap = half + (max(len_old, len_new) + 2) * PERIOD_NS
    for number in range(3):
        bits = transfer_bits(rng, width, 2 if number < 2 else 1)
        d_mosi, d_miso = rng.randint(low + 1, high - 1), rng.randint(low + 1, high - 1)
        # chip-select setup and hold at random down to their limit, T + m
        setup = rng.randint(PERIOD_NS + MARGIN_NS + 1, half)
        hold = rng.randint(PERIOD_NS + MARGIN_NS + 1, half)
        samples = wave.transfer(mode, 0, bits[0], bits[1], half, d_mosi, d_miso, setup=setup,
                                hold=hold, gap=gap)
        if number == 1:
            t_cs = wave.transfers[-1]["t_start"]
        for word, (mosi, miso) in enumerate(zip(split_words(bits[0], width),
                                                split_words(bits[1], width))):
            sent.append((samples[word * width], word_value(mosi, lsb_first, width),
                         word_value(miso, lsb_first, width)))
    wave.idle(gap)
    apply_at = sample_cycle(bench, t_cs) + offset
    assert apply_at > bench.cycle_now() + 1, "bench: the apply comes too early"
    task = cocotb.start_soon(bench.play(wave))
    await bench.apply_in(apply_at, new, glb)
    await task
    await ClockCycles(dut.clk_i, 2 * max(len_old, len_new) + 8)
    return sent


@cocotb.test()
async def test_apply_placements(dut):
    """Random placements of an apply around a transfer's start (from 3
    cycles before chip select is sampled to past its first sampling edge),
    with shrinks and growths of filter_len (15 -> 0, 0 -> 15, 3 -> 2, 2 -> 3
    and random), every mode, widths 4 to 9, both bit orders, skews at
    random in the legal range, chip-select setup and hold at random down to
    their limit: every word in memory equals the word sent and the model's
    record, no timestamp late or early. Cover point: cp_cfg_hold_filter."""
    bench = SpiBench(dut, "spi-cfg-hold-placements")
    rng = bench.rng
    await bench.start()
    glb = GlbCfg(ring_base=0x3900_0000, ring_size=1 << 16, pre_depth=32, flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 14)
    # the global part is taken at the arm from the pending copy
    await bench.apply(BusCfg(enable=1, trig_word_n=1), glb)
    await ClockCycles(dut.clk_i, 4)
    await bench.set_arm(1)
    arm_cycle = bench.arm_log[-1][0]
    await ClockCycles(dut.clk_i, 20)
    pairs = [(15, 0), (0, 15), (3, 2), (2, 3), (15, 2), (1, 15)]
    while len(pairs) < 18:
        len_old, len_new = rng.sample(range(16), 2)
        pairs.append((len_old, len_new))
    sent = []
    for index, (len_old, len_new) in enumerate(pairs):
        mode = rng.randrange(4)
        width = rng.randint(4, 9)
        lsb_first = rng.randrange(2)
        offset = rng.randint(-3, max(len_old, len_new) + 6)
        bench.log.info("case %d: L %d -> %d, mode %d, width %d, lsb %d, apply at c %+d", index,
                       len_old, len_new, mode, width, lsb_first, offset)
        sent += await placement_case(bench, glb, len_old, len_new, mode, width, lsb_first,
                                     offset)
    await bench.disarm_and_drain()
    records = memory_records(bench, glb)
    got = [(r.line, r.data, r.ts) for r in records]
    want = []
    for first, mosi, miso in sent:
        ts = sample_cycle(bench, first) - (arm_cycle + 1)
        want += [(0, mosi, ts), (1, miso, ts)]
    assert len(got) == len(want), f"{len(got)} records in memory, {len(want)} sent"
    late = [(g, w) for g, w in zip(got, want) if g[2] > w[2]]
    early = [(g, w) for g, w in zip(got, want) if g[2] < w[2]]
    bench.log.info("%d words sent, %d records in memory, %d late, %d early", len(sent),
                   len(records), len(late), len(early))
    assert not late and not early, f"timestamps late {late[:4]}, early {early[:4]}"
    bad = [(i, g, w) for i, (g, w) in enumerate(zip(got, want)) if g != w]
    assert not bad, f"first differences (index, memory, sent) {bad[:4]}"
    pred = check_against_model(bench, glb)
    held = held_adoptions(pred)
    bench.log.info("%d cycles with a changing apply held by a filter at an idle point",
                   len(held))
    assert held, "no apply was held by a filter"
    bench.cover("cp_cfg_hold_filter")
