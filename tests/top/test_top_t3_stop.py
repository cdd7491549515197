"""Target 3 in the stop bit at the top level: a pulse shorter than two ticks
on exactly the three tick samples that end at the first stop sample's tick
(at 16x the three ticks before it) changes no stop sample, for a frame with
data and for an all-zero frame, each followed back to back by 0xA5.
Lines bit-banged per cycle; memory and trig_o against the spec's values and the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [
        {"name": "os8", "parameters": {"N_CH": 8, "OVERSAMPLE": 8, "ACC_W": 32, "PRE_DEPTH": 1,
                                       "BURST_LEN": 1, "MAX_OUTSTANDING": 1}},
        {"name": "os8_fast", "parameters": {"N_CH": 8, "OVERSAMPLE": 8, "ACC_W": 32,
                                            "PRE_DEPTH": 1, "BURST_LEN": 1,
                                            "MAX_OUTSTANDING": 1}},
        {"name": "default"},
    ],
    "timeout_s": 600,
}

import math
import os
from bisect import bisect_left

import cocotb
from cocotb.triggers import ClockCycles

from model import rx_model
from model.ot_types import PAR_NONE, TRIG_PULSE, ChCfg, GlbCfg, Record
from probe_bench import N_CH, ProbeBench, rec_str
from top_bench import ACC_W, OVERSAMPLE, TRIG_DELAY_AFTER_STOP_TICK as TRIG_DELAY
from test_top_start_edge import CycleDriver

VARIANT = os.environ.get("OT_TEST_VARIANT", "default")
# Increments (spec section 3): 115,200 baud x 8 at ACC_W 32 (54.254 clocks a
# tick), 3.3 clocks a tick at ACC_W 32 (26.4 clocks a bit at 8x), and
# 115,200 baud x 16 at ACC_W 24 (27.127 clocks a tick).
BAUD_INC = {"os8": 79_164_837, "os8_fast": round((1 << 32) / 3.3), "default": 618_475}[VARIANT]
TICK_CLOCKS = (1 << ACC_W) / BAUD_INC
BIT_CLOCKS = OVERSAMPLE * TICK_CLOCKS      # the sender at the receiver's rate
DATA_BITS = 8
# Ticks from the first low tick sample of a clean start bit (tick a) to the
# first stop sample tick, 8N1 (spec 4.3): a + 8m + 6 at 8x with m = 9; at
# 16x the filter flips on tick a + 2 and the stop sample is tick 24 + 16 NB
# after that.
STOP_TICK = {8: 8 * (DATA_BITS + 1) + 6, 16: 2 + 24 + 16 * DATA_BITS}[OVERSAMPLE]
# The last of the pulse's three ticks: the stop sample tick at 8x (the vote
# of section 4.3), the tick before it at 16x (the filter of section 4.2).
PULSE_END_BEFORE_STOP = {8: 0, 16: 1}[OVERSAMPLE]
FIRST_BYTE, FOLLOWER = 0x11, 0xA5
CASES = (0x5A, 0x00)       # a frame with a low data bit 7, and an all-zero frame
RING_BASE, RING_BYTES = 0x0020_0000, 2048


def tick_cycles(inc_from, end_cycle):
    """Tick cycles of the phase accumulator (spec section 3) when baud_inc is
    0 before cycle ``inc_from`` and BAUD_INC from it on: acc is 0 in that
    cycle, and the k-th carry sets tick in cycle inc_from + ceil(k 2^ACC_W / BAUD_INC)."""
    out, index = [], 1
    while True:
        cycle = inc_from + -(-(index << ACC_W) // BAUD_INC)
        if cycle >= end_cycle:
            return out
        out.append(cycle)
        index += 1


def first_low_tick(ticks, start):
    """Index of the first tick sampling a start bit whose rx_i low is first
    sampled in ``start``: sync is low from start + 1 (spec 4.1)."""
    return bisect_left(ticks, start + 1)


def three_tick_run(ticks, index, gap):
    return ticks[index + 1] - ticks[index] == gap and ticks[index + 2] - ticks[index + 1] == gap


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def t3_top_stop_sample_pulse(dut):
    """0x11 fires the trigger (pattern length 1, mask 0, PULSE mode); then
    0x5A and 0x00, each with rx_i low for ceil(2P) clock samples so that
    sync is low on three ticks t, t + P, t + 2P and on no clock sample
    beyond them, t + 2P being the first stop sample tick at 8x and the tick
    before it at 16x, each followed at once by 0xA5. Memory: 0x11, 0x5A,
    0xA5, 0x00, 0xA5, no error flag, each with its trigger bit."""
    bench = ProbeBench(dut, f"top-t3-stop-{VARIANT}")
    await bench.start()
    samples = math.ceil(2 * TICK_CLOCKS)
    gap = samples // 2
    assert 2 * gap + 1 == samples and samples > 2 * TICK_CLOCKS > samples - 1
    ch0 = ChCfg(enable=1, baud_inc=BAUD_INC, data_bits=DATA_BITS, parity=PAR_NONE, two_stop=0,
                pat_len=1, pat_byte=[0, 0, 0, 0], pat_mask=[0, 0, 0, 0])
    chans = [ch0] + [ChCfg() for _ in range(N_CH - 1)]
    glb = GlbCfg(ring_base=RING_BASE, ring_size=RING_BYTES, pre_depth=1, trig_mode=TRIG_PULSE,
                 flush_timeout=0)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    # Applied in cycle a, adopted in a + 1 at an idle point, the increment
    # used from a + 2 on (spec 2.3).
    inc_from = bench.apply_log[-1][0] + 2
    await ClockCycles(dut.clk_i, 40)
    await bench.set_arm(1)

    driver = CycleDriver(bench)
    starts = {FIRST_BYTE: bench.cycle_now() + round(3 * BIT_CLOCKS)}
    end = driver.frame(0, starts[FIRST_BYTE], FIRST_BYTE, BIT_CLOCKS)
    ticks = tick_cycles(inc_from, end + round(40 * BIT_CLOCKS))
    pulses = {}
    for data in CASES:
        start = end + round(3 * BIT_CLOCKS)
        while True:
            stop = first_low_tick(ticks, start) + STOP_TICK
            if three_tick_run(ticks, stop - PULSE_END_BEFORE_STOP - 2, gap):
                break
            start += 1
        starts[data] = start
        pulses[data] = ticks[stop - PULSE_END_BEFORE_STOP - 2]
        end = driver.frame(0, start, data, BIT_CLOCKS)
        end = driver.frame(0, end, FOLLOWER, BIT_CLOCKS)
        # sync low in cycles t .. t + 2 gap: rx_i sampled low one cycle earlier.
        driver.pulse(0, pulses[data] - 1, samples)
    await driver.run()
    await ClockCycles(dut.clk_i, round(3 * BIT_CLOCKS))
    await bench.disarm_and_drain()
    end_cycle = bench.cycle_now()

    # The stimulus is the one meant, on the recorded line: the tick samples
    # of sync from four ticks before each case's stop sample tick through it
    # read 1, 1, 0, 0, 0 (at 16x 1, 0, 0, 0, 1), sync is low on exactly the
    # pulse's samples from the first of those ticks to the stop sample tick,
    # and the three low ticks are t, t + P, t + 2P.
    meta = rx_model.Levels(bench.transitions()[0])

    def sync(cycle):
        return meta.at(cycle - 1)
    ticks = tick_cycles(inc_from, end_cycle)
    assert ticks == rx_model.tick_cycles([(-1, 0), (inc_from, BAUD_INC)], end_cycle, ACC_W), \
        "the tick rule of section 3 and the model's tick generator disagree"
    stop_ticks = {}
    for data, start in starts.items():
        assert meta.at(start - 1) == 1 and all(meta.at(start + k) == 0 for k in range(3)), \
            f"frame {data:#x}: no start edge sampled in cycle {start}"
        stop_ticks[data] = ticks[first_low_tick(ticks, start) + STOP_TICK]
    for data, t in pulses.items():
        stop = ticks.index(stop_ticks[data])
        votes = [sync(ticks[k]) for k in range(stop - 4, stop + 1)]
        want = {8: [1, 1, 0, 0, 0], 16: [1, 0, 0, 0, 1]}[OVERSAMPLE]
        assert votes == want, f"frame {data:#x}: tick samples of sync {votes}, expected {want}"
        window = range(ticks[stop - 4], stop_ticks[data] + 1)
        low = [c for c in window if sync(c) == 0]
        assert low == list(range(t, t + samples)), (
            f"frame {data:#x}: sync low in {low[:2]}..{low[-2:]}, "
            f"the pulse is {t}..{t + samples - 1}")
        on_ticks = [c for c in ticks if t <= c < t + samples]
        assert on_ticks == [t, t + gap, t + 2 * gap] \
            and t + 2 * gap == ticks[stop - PULSE_END_BEFORE_STOP], \
            f"frame {data:#x}: pulse ticks {on_ticks}, stop sample tick {stop_ticks[data]}"
        assert sync(t - 1) == 1 and sync(t + samples) == 1
    dut._log.info("OVERSAMPLE %d, %.3f clocks a tick: %d-sample pulses (2P = %.2f) on ticks "
                  "t, +%d, +%d at %s; first stop sample ticks %s", OVERSAMPLE, TICK_CLOCKS,
                  samples, 2 * TICK_CLOCKS, gap, 2 * gap, list(pulses.values()),
                  [stop_ticks[d] for d in CASES])

    # The requirement's values: data and flags of every record in memory.
    wr_ptr, wrapped = int(dut.wr_ptr_o.value), int(dut.wrap_o.value)
    got = bench.read_ring(glb, wr_ptr, wrapped)
    fields = [(r.channel, r.data, r.parity_err, r.framing_err, r.brk, r.trigger, r.lost, r.gap)
              for r in map(Record.unpack, got)]
    sent = [FIRST_BYTE, CASES[0], FOLLOWER, CASES[1], FOLLOWER]
    expected = [(0, data, 0, 0, 0, 1, 0, 0) for data in sent]
    assert fields == expected, (
        f"records {[rec_str(r) for r in got]}: expected {[hex(d) for d in sent]}, each with "
        f"its trigger bit and no error flag (a pulse under two ticks changes no stop sample)")
    assert int(dut.ovf_o.value) == 0 and int(dut.bus_err_o.value) == 0
    # trig_o: one clock per frame (PULSE), TRIG_DELAY clocks after the first
    # stop sample tick of each frame started from an idle line.
    trig = bench.levels("trig_o", end_cycle)
    rises = [n for n in range(1, end_cycle + 1) if trig[n] and not trig[n - 1]]
    assert len(rises) == len(sent) and all(not trig[n + 1] for n in rises), \
        f"trig_o pulses at {rises}, expected {len(sent)} of one clock"
    for data in (FIRST_BYTE,) + CASES:
        assert stop_ticks[data] + TRIG_DELAY in rises, (
            f"frame {data:#x}: trig_o rises at {rises}, expected at "
            f"{stop_ticks[data] + TRIG_DELAY} ({TRIG_DELAY} after the first stop sample tick "
            f"{stop_ticks[data]})")

    # Memory, trig_o and the stop strobes against the models.
    pred = bench.predict(end_cycle)
    session = pred.sessions[-1]
    strobes = {f.data: f.strobe_cycle for f in pred.frames[0] if f.data != FOLLOWER}
    want = {data: stop_ticks[data] + TRIG_DELAY - 1 for data in (FIRST_BYTE,) + CASES}
    assert strobes == want, f"model stop strobes {strobes}, spec 4.3 gives {want}"
    bench.check_ring(glb, session.expected, wr_ptr, wrapped, "capture")
    bench.check_trig(pred, session.arm_cycle)
    bench.check_axi()
