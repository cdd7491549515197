"""Target 3 in the stop bit at the top level: a pulse under two ticks on the three tick samples
that end at the first stop sample's tick (at 16x the three before it) changes no stop sample of
0x5A or 0x00, each followed back to back by 0xA5; at 8x a second pulse in that 0xA5 (data bit 0
or 3, stop bit; behind 8N2's second stop bit; on a capture's cycles) changes none of its bits,
0xA5 placed for its own start edge. Lines bit-banged per cycle; against the spec and models.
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
from test_top_start_edge import CycleDriver, on_whole_ns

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


def tick_cycles(inc_from, end_cycle, baud_inc=BAUD_INC):
    """Tick cycles of the phase accumulator (spec section 3) when baud_inc is
    0 before cycle ``inc_from`` and ``baud_inc`` from it on: acc is 0 in that
    cycle, and the k-th carry sets tick in cycle inc_from + ceil(k 2^ACC_W / baud_inc)."""
    out, index = [], 1
    while True:
        cycle = inc_from + -(-(index << ACC_W) // baud_inc)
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


async def configure_channel0(bench, two_stop=0, baud_inc=BAUD_INC,
                             ring=(RING_BASE, RING_BYTES)):
    """Channel 0 enabled at ``baud_inc``, 8 data bits, no parity, ``two_stop``,
    pattern length 1 with mask 0 (every good frame a hit); the others off;
    pre_depth 1, PULSE mode, the ring (base, bytes) cleared; applied.
    Returns the global settings and the first cycle that uses the
    increment: applied in cycle a, adopted in a + 1 at an idle point, used
    from a + 2 on (spec 2.3)."""
    ch0 = ChCfg(enable=1, baud_inc=baud_inc, data_bits=DATA_BITS, parity=PAR_NONE,
                two_stop=two_stop, pat_len=1, pat_byte=[0, 0, 0, 0], pat_mask=[0, 0, 0, 0])
    chans = [ch0] + [ChCfg() for _ in range(N_CH - 1)]
    glb = GlbCfg(ring_base=ring[0], ring_size=ring[1], pre_depth=1, trig_mode=TRIG_PULSE,
                 flush_timeout=0)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    return glb, bench.apply_log[-1][0] + 2


async def drain_and_read_line(bench, inc_from, starts=None, baud_inc=BAUD_INC):
    """Three bit times (at ``baud_inc``) after the driver's last change,
    disarm and drain; channel 0's line as recorded and its tick cycles to
    the end, checked against the model's tick generator; with ``starts``
    {byte: the cycle rx_i is first sampled low}, each start edge on the line
    (high before, low for three cycles) and its first low tick sample.
    Returns the end cycle, the line, sync by cycle, the tick cycles and
    {byte: first low tick sample index}."""
    await ClockCycles(bench.dut.clk_i, round(3 * OVERSAMPLE * ((1 << ACC_W) / baud_inc)))
    await bench.disarm_and_drain()
    end_cycle = bench.cycle_now()
    meta = rx_model.Levels(bench.transitions()[0])

    def sync(cycle):
        return meta.at(cycle - 1)
    ticks = tick_cycles(inc_from, end_cycle, baud_inc)
    assert ticks == rx_model.tick_cycles([(-1, 0), (inc_from, baud_inc)], end_cycle, ACC_W), \
        "the tick rule of section 3 and the model's tick generator disagree"
    first_low = {}
    for byte, begin in (starts or {}).items():
        assert meta.at(begin - 1) == 1 and all(meta.at(begin + k) == 0 for k in range(3)), \
            f"frame {byte:#x}: no start edge sampled in cycle {begin}"
        first_low[byte] = first_low_tick(ticks, begin)
    return end_cycle, meta, sync, ticks, first_low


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
    glb, inc_from = await configure_channel0(bench)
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
    end_cycle, meta, sync, ticks, first_low = await drain_and_read_line(bench, inc_from, starts)

    # The stimulus is the one meant, on the recorded line: the tick samples
    # of sync from four ticks before each case's stop sample tick through it
    # read 1, 1, 0, 0, 0 (at 16x 1, 0, 0, 0, 1), sync is low on exactly the
    # pulse's samples from the first of those ticks to the stop sample tick,
    # and the three low ticks are t, t + P, t + 2P.
    stop_ticks = {data: ticks[first_low[data] + STOP_TICK] for data in starts}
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


# Behind a stop bit that carried such a pulse the next frame is placed for
# its own start edge (spec 4.3, the start estimate and its margins), so a
# second pulse under two ticks inside one of its data or stop bits is
# outvoted there too. The second pulse covers indices 1 to 3 of the bit
# (tick samples a + 8m + 1 .. a + 8m + 3, m the bit's position, a the own
# start edge's first low tick sample). A frame placed three ticks early
# would vote the bit's indices -1 to 3: after a bit of the other level
# (0xA5's data bits 0 and 3) four of the five votes would be the pulse's
# level; in the stop bit trig_o's cycle shows it.
PULSE_INDEX = 1


def at_8x(function):
    """A case of the 8x start estimate: registered at OVERSAMPLE 8 only."""
    if OVERSAMPLE != 8:
        return function
    return cocotb.test(timeout_time=100, timeout_unit="ms")(function)


def bit_level(data, position, two_stop):
    """Level of position m of an 8N1 or 8N2 frame: 0 the start bit, 1..8 the
    data bits, 9 (and 10 at 8N2) the stop bits."""
    if position == 0:
        return 0
    if position <= DATA_BITS:
        return (data >> (position - 1)) & 1
    assert position <= DATA_BITS + 1 + two_stop
    return 1


def check_behind(bench, name, glb, data, starts, stamps, end_cycle, inc_from, arm_cycle):
    """Memory, trig_o and the models for 0x11, ``data`` with its stop pulse
    and 0xA5 right behind it (``starts``: the sample cycles of their start
    edges): the records as sent, each with its trigger bit and no error
    flag, with the timestamps ``stamps`` (spec 4.4); trig_o TRIG_DELAY
    clocks after each frame's first stop sample tick as its own start edge
    places it, 0xA5's too (spec 4.3, margins)."""
    dut = bench.dut
    ticks = tick_cycles(inc_from, end_cycle)
    wr_ptr, wrapped = int(dut.wr_ptr_o.value), int(dut.wrap_o.value)
    got = bench.read_ring(glb, wr_ptr, wrapped)
    fields = [(r.channel, r.data, r.parity_err, r.framing_err, r.brk, r.trigger, r.lost, r.gap)
              for r in map(Record.unpack, got)]
    sent = [FIRST_BYTE, data, FOLLOWER]
    expected = [(0, byte, 0, 0, 0, 1, 0, 0) for byte in sent]
    assert fields == expected, (
        f"{name}: records {[rec_str(r) for r in got]}: expected {[hex(d) for d in sent]}, each "
        f"with its trigger bit and no error flag (a pulse under two ticks changes no bit)")
    got_ts = [Record.unpack(r).ts for r in got]
    want_ts = [stamps[byte] for byte in sent]
    assert got_ts == want_ts, f"{name}: record timestamps {got_ts}, spec 4.4 gives {want_ts}"
    assert int(dut.ovf_o.value) == 0 and int(dut.bus_err_o.value) == 0
    # trig_o: one clock per frame (PULSE), TRIG_DELAY clocks after the first
    # stop sample tick of each frame.
    trig = bench.levels("trig_o", end_cycle)
    rises = [n for n in range(1, end_cycle + 1) if trig[n] and not trig[n - 1]]
    assert len(rises) == len(sent) and all(not trig[n + 1] for n in rises), \
        f"{name}: trig_o pulses at {rises}, expected {len(sent)} of one clock"
    stop_ticks = {byte: ticks[first_low_tick(ticks, starts[byte]) + STOP_TICK] for byte in sent}
    want_rises = [stop_ticks[byte] + TRIG_DELAY for byte in sent]
    assert rises == want_rises, (
        f"{name}: trig_o rises at {rises}, expected {TRIG_DELAY} after the first stop sample "
        f"ticks {[stop_ticks[byte] for byte in sent]} of their own start edges: {want_rises}")

    # The models: each frame's stop strobe the cycle after that tick (spec
    # 4.3), then memory and trig_o cycle by cycle.
    pred = bench.predict(end_cycle)
    session = pred.sessions[-1]
    assert session.arm_cycle == arm_cycle, \
        f"{name}: the model's arm in cycle {session.arm_cycle}, arm_i rose in {arm_cycle}"
    strobes = {f.data: f.strobe_cycle for f in pred.frames[0]}
    want = {byte: stop_ticks[byte] + TRIG_DELAY - 1 for byte in sent}
    assert strobes == want, f"{name}: model stop strobes {strobes}, spec 4.3 gives {want}"
    bench.check_ring(glb, session.expected, wr_ptr, wrapped, name)
    bench.check_trig(pred, session.arm_cycle)
    bench.check_axi()


async def pulse_behind_stop_pulse(dut, name, two_stop, position):
    """0x11 fires the trigger (pattern length 1, mask 0, PULSE mode); then
    0x5A with rx_i low for ceil(2P) clock samples on the three ticks that end
    at its last stop sample tick, and 0xA5 right behind it with rx_i
    inverted for ceil(2P) clock samples on ticks a + 8m + 1 .. a + 8m + 3 of
    its position m. Memory: 0x11, 0x5A, 0xA5, no error flag, each with its
    trigger bit; 0xA5's timestamp is the first pulse's edge (spec 4.4), its
    samples placed for its own start edge (spec 4.3)."""
    bench = ProbeBench(dut, f"top-t3-behind-stop-pulse-{name}-{VARIANT}")
    await on_whole_ns()
    await bench.start()
    samples = math.ceil(2 * TICK_CLOCKS)
    gap = samples // 2
    assert 2 * gap + 1 == samples and samples > 2 * TICK_CLOCKS > samples - 1
    glb, inc_from = await configure_channel0(bench, two_stop)
    await ClockCycles(dut.clk_i, 40)
    await bench.set_arm(1)
    arm_cycle = bench.arm_log[-1][0]

    # The driver sends a second stop bit as a ninth data bit of 1.
    sent_bits = DATA_BITS + two_stop
    frame_clocks = round((sent_bits + 2) * BIT_CLOCKS)
    last_stop = STOP_TICK + OVERSAMPLE * two_stop
    driver = CycleDriver(bench)
    starts = {FIRST_BYTE: bench.cycle_now() + round(3 * BIT_CLOCKS)}
    end = driver.frame(0, starts[FIRST_BYTE], FIRST_BYTE | (two_stop << DATA_BITS), BIT_CLOCKS,
                       sent_bits)
    ticks = tick_cycles(inc_from, end + round(40 * BIT_CLOCKS))
    # The first start from three bit times after 0x11 at which both pulses
    # cover three ticks and, between the first pulse and 0xA5's first low
    # tick sample, one or two tick samples see the stop bit high.
    data, start = CASES[0], end + round(3 * BIT_CLOCKS)
    while True:
        stop = first_low_tick(ticks, start) + last_stop
        follower_first = first_low_tick(ticks, start + frame_clocks)
        second = follower_first + OVERSAMPLE * position + PULSE_INDEX
        if three_tick_run(ticks, stop - 2, gap) and three_tick_run(ticks, second, gap) \
                and follower_first - stop in (2, 3):
            break
        start += 1
    starts[data] = start
    pulses = {data: ticks[stop - 2], FOLLOWER: ticks[second]}
    end = driver.frame(0, start, data | (two_stop << DATA_BITS), BIT_CLOCKS, sent_bits)
    starts[FOLLOWER] = end
    assert end == start + frame_clocks
    driver.frame(0, end, FOLLOWER | (two_stop << DATA_BITS), BIT_CLOCKS, sent_bits)
    for pulse_first in pulses.values():
        # sync inverted from pulse_first for 2 gap + 1 cycles: rx_i sampled
        # one cycle earlier.
        driver.pulse(0, pulse_first - 1, samples)
    await driver.run()
    end_cycle, meta, sync, ticks, first_low = await drain_and_read_line(bench, inc_from, starts)

    # The stimulus is the one meant, on the recorded line: sync through 0x5A's
    # last stop sample tick reads 1, 1, 0, 0, 0 on its last five tick samples,
    # 0xA5's start edge follows that stop bit at once, and in each pulsed bit
    # sync leaves the bit's level on exactly the pulse's samples, on three
    # ticks t, t + P, t + 2P at the places planned.
    stop = first_low[data] + last_stop
    votes = [sync(ticks[k]) for k in range(stop - 4, stop + 1)]
    assert votes == [1, 1, 0, 0, 0], f"frame {data:#x}: last stop votes of sync {votes}"
    for byte, index, bit in ((data, stop - 2, DATA_BITS + 1 + two_stop),
                             (FOLLOWER, first_low[FOLLOWER] + OVERSAMPLE * position
                              + PULSE_INDEX, position)):
        pulse_first = pulses[byte]
        level = bit_level(byte, bit, two_stop)
        # The bit on sync, one cycle after the driver's sample cycles.
        window = range(starts[byte] + round(bit * BIT_CLOCKS) + 1,
                       starts[byte] + round((bit + 1) * BIT_CLOCKS) + 1)
        flipped = [c for c in window if sync(c) != level]
        pulse_end = pulse_first + samples
        assert flipped == list(range(pulse_first, pulse_end)), (
            f"frame {byte:#x} position {bit}: sync off its level {level} in "
            f"{flipped[:2]}..{flipped[-2:]}, the pulse is {pulse_first}..{pulse_end - 1}")
        on_ticks = [c for c in ticks if pulse_first <= c < pulse_end]
        assert on_ticks == [pulse_first + k * gap for k in range(3)] == ticks[index:index + 3], \
            f"frame {byte:#x}: pulse ticks {on_ticks}, planned {ticks[index:index + 3]}"
    # Between the first pulse and 0xA5's start edge one or two tick samples
    # see the line high, fewer than the three that open the edge lock: the
    # pulse's edge is 0xA5's start edge (spec 4.4).
    high_run = [c for c in ticks if pulses[data] + samples <= c <= starts[FOLLOWER]]
    assert 1 <= len(high_run) <= 2, f"tick samples between the pulse and 0xA5: {high_run}"
    assert end_cycle > ticks[first_low[FOLLOWER] + last_stop] + 2 * TRIG_DELAY
    dut._log.info("%s, %.3f clocks a tick: %d-sample pulses at %s (0x5A's last stop sample "
                  "tick %d, 0xA5 from %d, position %d); timestamps of the cycles from %d",
                  name, TICK_CLOCKS, samples, list(pulses.values()), ticks[stop], starts[FOLLOWER],
                  position, arm_cycle + 1)

    # Each timestamp from the cycle at whose end rx_i was first sampled low,
    # counted from 0 in the cycle after the arm (spec 4.4), 0xA5's from the
    # first pulse's edge.
    edges = {FIRST_BYTE: starts[FIRST_BYTE] - 1, data: starts[data] - 1,
             FOLLOWER: pulses[data] - 2}
    stamps = {byte: edge - (arm_cycle + 1) for byte, edge in edges.items()}
    check_behind(bench, name, glb, data, starts, stamps, end_cycle, inc_from, arm_cycle)


@at_8x
async def t3_top_behind_stop_pulse_data_bit0(dut):
    """8N1; the second pulse low in 0xA5's data bit 0, a 1."""
    await pulse_behind_stop_pulse(dut, "data bit 0", two_stop=0, position=1)


@at_8x
async def t3_top_behind_stop_pulse_data_bit3(dut):
    """8N1; the second pulse high in 0xA5's data bit 3, a 0 between a 1 and a 0."""
    await pulse_behind_stop_pulse(dut, "data bit 3", two_stop=0, position=4)


@at_8x
async def t3_top_behind_stop_pulse_stop_bit(dut):
    """8N1; the second pulse low in 0xA5's stop bit."""
    await pulse_behind_stop_pulse(dut, "stop bit", two_stop=0, position=DATA_BITS + 1)


@at_8x
async def t3_top_behind_stop_pulse_8n2(dut):
    """8N2, the first pulse in 0x5A's second stop bit; the second low in 0xA5's data bit 0."""
    await pulse_behind_stop_pulse(dut, "8N2 data bit 0", two_stop=1, position=1)


# The cycles of a capture at each 8x tick period, as its records count them
# (the timestamp of the cycle, spec 4.4): 0x5A's start edge, the low pulse in
# its stop bit (first cycle, clock samples), 0xA5's start edge and the low
# pulse in 0xA5's data bit 0, a 1. Every other bit edge is a start edge plus
# round(8Pk); 0xA5 starts one clock after ten of 0x5A's bit times (its stop
# bit 9,607 to 10,041 at 115,200 baud, 612 to 638 at P = 3.3; 0xA5's data bit
# 0 10,476 to 10,909, bit 1 from 10,910). At the tick phase used the pulse in
# data bit 0 covers two tick samples, its indices 1 and 2: a frame placed
# three ticks early would vote the start bit's last tick sample, index 0 and
# the pulse's two, three lows of five, and read 0xA4.
CAPTURE_CYCLES = {
    "os8": {"start": 5701, "stop_pulse": (9871, 109), "follower": 10042,
            "data_pulse": (10530, 109)},
    "os8_fast": {"start": 374, "stop_pulse": (627, 7), "follower": 639, "data_pulse": (668, 7)},
}


def capture_arm_cycle(inc_from, earliest, capture):
    """The first arm cycle from ``earliest`` whose tick phase puts the
    capture's stop pulse on exactly the three tick samples that end at
    0x5A's first stop sample tick, from the clock of the first to the clock
    of the third. A timestamp t is rx_i's sample cycle t + arm + 2 (sync one
    cycle later)."""
    first, samples = capture["stop_pulse"]
    span = round(50 * BIT_CLOCKS)
    ticks = tick_cycles(inc_from, earliest + span + capture["follower"] + round(20 * BIT_CLOCKS))
    for arm_cycle in range(earliest, earliest + span):
        stop = first_low_tick(ticks, capture["start"] + arm_cycle + 2) + STOP_TICK
        pulse_first = first + arm_cycle + 3
        if ticks[stop - 2] == pulse_first and ticks[stop] == pulse_first + samples - 1:
            return arm_cycle
    raise AssertionError(f"no arm cycle in {earliest}..{earliest + span - 1} puts the pulse "
                         f"from timestamp {first} on the three tick samples of the stop sample")


@at_8x
async def t3_top_behind_stop_pulse_capture_cycles(dut):
    """0x11 fires the trigger (8N1, pattern length 1, mask 0, PULSE mode),
    its stop bit ending one bit time before 0x5A; then 0x5A, its stop pulse
    and 0xA5 with its pulse in data bit 0 on CAPTURE_CYCLES, the arm at the
    tick phase that puts the stop pulse on the three tick samples that end
    at 0x5A's first stop sample tick. Memory: 0x11, 0x5A, 0xA5, each with
    its trigger bit and no error flag, 0xA5's timestamp the stop pulse's
    edge (spec 4.4); 0xA5 placed for its own start edge (spec 4.3)."""
    name = f"capture cycles, P = {TICK_CLOCKS:.3f}"
    capture = CAPTURE_CYCLES[VARIANT]
    bench = ProbeBench(dut, f"top-t3-behind-stop-pulse-capture-{VARIANT}")
    await on_whole_ns()
    await bench.start()
    samples = math.ceil(2 * TICK_CLOCKS)
    assert capture["stop_pulse"][1] == capture["data_pulse"][1] == samples
    glb, inc_from = await configure_channel0(bench)
    arm_cycle = capture_arm_cycle(inc_from, bench.cycle_now() + 40, capture)

    def sample_cycle(stamp):
        return stamp + arm_cycle + 2
    stamps = {FIRST_BYTE: capture["start"] - round((DATA_BITS + 3) * BIT_CLOCKS),
              CASES[0]: capture["start"], FOLLOWER: capture["follower"]}
    assert stamps[FIRST_BYTE] > BIT_CLOCKS, "0x11 less than a bit time after the arm"
    starts = {byte: sample_cycle(stamp) for byte, stamp in stamps.items()}
    driver = CycleDriver(bench)
    driver.set_arm(arm_cycle, 1)
    for byte, start in starts.items():
        driver.frame(0, start, byte, BIT_CLOCKS)
    for first, clocks in (capture["stop_pulse"], capture["data_pulse"]):
        driver.pulse(0, sample_cycle(first), clocks)
    await driver.run()
    assert bench.arm_log[-1] == (arm_cycle, 1)
    end_cycle, meta, _, ticks, _ = await drain_and_read_line(bench, inc_from)

    # The stimulus is the capture's, on the recorded line: rx_i off the level
    # of 0x5A's stop bit and of 0xA5's data bit 0 on exactly the pulses'
    # cycles, 0xA5's start edge at its cycle; the stop pulse on sync on the
    # three tick samples that end at 0x5A's first stop sample tick, and no
    # clock sample beyond them; one or two tick samples between it and 0xA5's
    # start edge see the line high, fewer than the three that open the edge
    # lock, so the stop pulse's edge is 0xA5's start edge (spec 4.4).
    for byte, begin in starts.items():
        assert meta.at(begin - 1) == 1 and meta.at(begin) == 0, \
            f"frame {byte:#x}: no start edge sampled at timestamp {stamps[byte]}"
    for byte, bit, (first, clocks) in ((CASES[0], DATA_BITS + 1, capture["stop_pulse"]),
                                       (FOLLOWER, 1, capture["data_pulse"])):
        level = bit_level(byte, bit, 0)
        begin = stamps[byte] + round(bit * BIT_CLOCKS)
        end = stamps[FOLLOWER] if byte == CASES[0] else stamps[byte] + round(2 * BIT_CLOCKS)
        off = [t for t in range(begin, end) if meta.at(sample_cycle(t)) != level]
        assert off == list(range(first, first + clocks)), (
            f"frame {byte:#x} position {bit} (timestamps {begin}..{end - 1}): rx_i off its "
            f"level {level} in {off[:2]}..{off[-2:]}, the pulse is {first}..{first + clocks - 1}")
    first_low = {byte: first_low_tick(ticks, start) for byte, start in starts.items()}
    stop = first_low[CASES[0]] + STOP_TICK
    # Both pulses on sync, one cycle after rx_i's sample cycles.
    stop_sync, data_sync = (sample_cycle(capture[key][0]) + 1
                            for key in ("stop_pulse", "data_pulse"))
    on_stop = [c for c in ticks if stop_sync <= c < stop_sync + samples]
    assert on_stop == ticks[stop - 2:stop + 1] and on_stop[0] == stop_sync \
        and on_stop[-1] == stop_sync + samples - 1, (
            f"stop pulse on sync {stop_sync}..{stop_sync + samples - 1}: on ticks {on_stop}, "
            f"0x5A's first stop sample tick {ticks[stop]}")
    high_run = [c for c in ticks if stop_sync + samples <= c <= starts[FOLLOWER]]
    assert 1 <= len(high_run) <= 2, f"tick samples between the stop pulse and 0xA5: {high_run}"
    bit0 = first_low[FOLLOWER] + OVERSAMPLE
    indices = [index - bit0 for index, c in enumerate(ticks)
               if data_sync <= c < data_sync + samples]
    assert indices == [1, 2], \
        f"the pulse in 0xA5's data bit 0 on its tick samples {indices}, not 1 and 2"
    assert end_cycle > ticks[first_low[FOLLOWER] + STOP_TICK] + 2 * TRIG_DELAY
    dut._log.info("%s: arm in cycle %d, %d after the increment took effect; 0x5A's first stop "
                  "sample tick %d (sync showing timestamp %d), the stop pulse on its last three; "
                  "%d tick sample(s) high before 0xA5; 0xA5's data bit 0 pulse on its indices %s",
                  name, arm_cycle, arm_cycle - inc_from, ticks[stop],
                  ticks[stop] - arm_cycle - 3, len(high_run), indices)
    want_ts = {**stamps, FOLLOWER: capture["stop_pulse"][0]}
    check_behind(bench, name, glb, CASES[0], starts, want_ts, end_cycle, inc_from, arm_cycle)
