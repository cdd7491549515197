"""Channel receive sweeps at OVERSAMPLE 8 played natively. The test describes
the line of every segment in files; tb_ot_channel_play plays them on LANES
channels side by side with its own clock and writes every record and hit,
which are checked here afterwards against the bytes sent, spec 4.3's
idle-gap rule and spec 4.4's edge-lock rule worked out from the
synchronized line, and, on a fixed-seed sample of the segments, against the
channel model cycle for cycle. Hundreds of thousands of frames cost minutes
this way: the test takes part in a run only at its start and its end. The
bench is built without the design's assertions and cover properties (see
BUILD), so these tests hit no cover point.
"""
BUILD = {
    "toplevel": "tb_ot_channel_play",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/common/ot_sync_2ff.sv",
                "rtl/uart/ot_tick_gen.sv", "rtl/uart/ot_low_run.sv",
                "rtl/uart/ot_glitch_filter.sv", "rtl/uart/ot_uart_rx.sv",
                "rtl/uart/ot_trig_match.sv", "rtl/uart/ot_channel.sv",
                "tests/unit/tb_ot_channel_play.sv"],
    # The bench makes its own clock. The test reads and writes only the
    # bench's ports, so the design's signals are kept private (four times
    # faster), and the Verilated C++ is compiled at -O2 (twice as fast).
    # Built without the design's assertions and cover properties: under
    # cocotb's simulation loop the guard of every assertion (ot_assert.svh,
    # $time == 0) reads the time through a function call in every cycle,
    # which makes a channel cycle nine times as long (nineteen in a coverage
    # build, with the cover modules); the records are checked against the
    # frames sent and the model instead.
    "build_args": ["--timing", "--no-public-flat-rw", "-CFLAGS", "-O2", "--no-assert"],
    "parameters": {"OVERSAMPLE": 8, "ACC_W": 32, "LANES": 16},
    "variants": [
        {"name": "seven_stop_a", "parameters": {}},
        {"name": "seven_stop_b", "parameters": {}},
    ],
    "timeout_s": 1200,
}

import array
import ast
import bisect
import math
import os
import pathlib
import random
import sys
import tempfile
import time

import cocotb
from cocotb.triggers import ValueChange

from model.ot_types import ChCfg, Frame, PAR_EVEN, PAR_NONE, PAR_ODD
from model.rx_model import STATE_NAMES, GlitchFilter, RxModel

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
VARIANT = os.environ.get("OT_TEST_VARIANT", "")
OS = PARAMS.get("OVERSAMPLE", 8)
ACC_W = PARAMS.get("ACC_W", 32)
LANES = PARAMS.get("LANES", 16)
MOD = 1 << ACC_W
# The bench's memories (tb_ot_channel_play FRAME_WORDS, PULSE_WORDS) and
# the length of dir_i in bytes.
FRAME_WORDS = 1 << 19
PULSE_WORDS = 1 << 18
DIR_BYTES = 512
# Frames of a segment: each segment is a reset, an adoption and this many
# cases, so that the model can run a segment from its reset.
SEGMENT_CASES = 48
# Idle line before a segment's first frame and after its last, in bit times.
SEGMENT_LEAD_BITS = 4
SEGMENT_TAIL_BITS = 3
# Sender phases within a clock period, in 1/32 of a clock: the sub-cycle
# phase of a case's start edges, tried from a random one on for each case.
EDGE_PHASES = tuple(range(1, 32, 2))
# Segments of each format checked against the model in each sweep.
MODEL_SEGMENTS = 3
FORMATS = ((PAR_NONE, 0), (PAR_EVEN, 0), (PAR_ODD, 0), (PAR_NONE, 1), (PAR_EVEN, 1),
           (PAR_ODD, 1))
# How far the search for a start edge at a place goes, in cycles.
SCAN_CYCLES = 20_000
KIND_SEGMENT, KIND_FRAME, KIND_END, KIND_LAST = 0x1, 0x2, 0x3, 0xF
# The kinds of case counted and logged per format (Sweep.case).
STAT_KEYS = ("cases", "pulse on the third to fifth tick samples", "long starts",
             "long starts, pulse on the third to fifth tick samples",
             "low run before the pulse not long", "long starts, low run before the pulse not long",
             "stop pulse's edge as timestamp", "long starts, stop pulse's edge as timestamp",
             "stop pulse reaching the start bit", "seven-sample frames with gap flag 1",
             "lead frames with gap flag 1")


def only(*variants, **kwargs):
    """Register the test in the named variants only, so that the sweeps split
    over two jobs that run side by side. The simulated time is the bench's
    clock of 20 time units (the simulator's default unit): a run of a sweep
    is about 2 million cycles, so timeout_time=1 ms (50 million cycles at 20
    ps) only ends a bench that stopped playing."""
    def wrap(function):
        return cocotb.test(**kwargs)(function) if VARIANT in variants else function
    return wrap


def format_name(parity, two_stop):
    return f"8{'NEO'[parity]}{1 + two_stop}"


def parity_of(data, parity):
    ones = bin(data).count("1")
    return ones % 2 if parity == PAR_EVEN else 1 - ones % 2


class Grid:
    """The channel's ticks (spec 3) in cycles counted from its adoption
    (cycle 0): the accumulator at 0 until then, the increment from the next
    cycle on, so that cycles 1..c hold floor((c - 1) * inc / 2^ACC_W)
    ticks."""

    def __init__(self, inc):
        self.inc = inc

    def count(self, cycle):
        """Ticks in the cycles up to ``cycle``."""
        return ((cycle - 1) * self.inc) >> ACC_W if cycle >= 1 else 0

    def tick(self, index):
        """The cycle of tick ``index`` (from 1)."""
        return 1 + -(-(index << ACC_W) // self.inc)

    def at_or_after(self, cycle):
        """The index of the first tick in ``cycle`` or later."""
        return self.count(cycle - 1) + 1

    def place(self, acc_before):
        """Where a start edge that the synchronized line shows from cycle e
        on lies against the ticks, from the accumulator in cycle e - 1: its
        tick phase (clocks since the last tick at or before e) and the clocks
        from e to each of the next OS ticks, as t3_place of the channel
        tests gives it."""
        offsets = tuple(-(-((j + 1) * MOD - acc_before) // self.inc) - 1 for j in range(OS))
        phase = 0 if offsets[0] == 0 else acc_before // self.inc + 1
        return phase, offsets

    def seven_places(self, lengths):
        """The places whose start bit of one of ``lengths`` clocks holds OS - 1
        tick samples, as sorted intervals of the accumulator in the cycle
        before the edge: (interval starts, [(place, start bit length), ..] for
        each interval)."""
        cuts = {0}
        for j in range(-1, OS):
            for m in range(0, (j + 2) * MOD // self.inc + 2):
                cut = (j + 1) * MOD - m * self.inc
                if 0 < cut < MOD:
                    cuts.add(cut)
        starts = sorted(cuts)
        keys = []
        for start in starts:
            place = self.place(start)
            keys.append([(place, length) for length in lengths
                         if sum(offset < length for offset in place[1]) == OS - 1])
        return starts, keys


def lock_released(grid, high_from, low_at):
    """Spec 4.4: whether a high run of the synchronized line from cycle
    ``high_from`` to the cycle before ``low_at`` releases the edge lock:
    three of its tick samples and one clock sample more, before the first or
    after the third."""
    first = grid.at_or_after(high_from)
    if grid.count(low_at - 1) - first + 1 < 3:
        return False
    return grid.tick(first) > high_from or grid.tick(first + 2) + 1 < low_at


def run_is_long(inc, first, last):
    """Spec 4.6: whether a low run of the synchronized line from cycle
    ``first`` to cycle ``last`` has lasted two tick periods in ``last``."""
    return (last - first) * inc >= 1 << (ACC_W + 1)


def filter_passes(grid, level_at, first, last):
    """Spec 4.2's glitch filter (the model's) on the synchronized line from
    cycle ``first``, at rest on the high level there (the count saturated,
    no flip waiting, the clock samples before its last two ticks high), to
    ``last``: whether its output is 0 in a cycle of that span."""
    filt = GlitchFilter()
    next_tick = grid.tick(grid.at_or_after(first))
    for cycle in range(first, last + 1):
        sync = level_at(cycle)
        if filt.output(sync) == 0:
            return True
        tick = cycle == next_tick
        if tick:
            next_tick = grid.tick(grid.count(cycle) + 1)
        filt.step(sync, tick)
    return False


class Segment:
    """One segment of a lane: its configuration, its frames (t0 in 32.32
    relative cycles of rx_i, levels, width), its inverting pulses (first
    relative cycle of rx_i, clock samples), its last relative cycle, and per
    frame sent the expected record (data, gap flag, relative cycle of the
    synchronized start edge of its timestamp) and what the case was."""

    def __init__(self, fmt, cfg):
        self.fmt = fmt
        self.cfg = cfg
        self.frames = []
        self.pulses = []
        self.expected = []
        self.described = []
        self.starts = []
        self.end = 0


class Sweep:
    """The seven-sample sweep behind a stop-bit pulse at one tick period, all
    six formats: the cases, their segments and the counts to log."""

    def __init__(self, tick, seed):
        self.tick = tick
        self.inc = round(MOD / tick)
        self.period = MOD / self.inc
        self.grid = Grid(self.inc)
        self.bit_q = round(OS * (1 << 64) / self.inc)      # 32.32 clocks
        self.rng = random.Random(seed)
        self.limit = math.ceil(2 * self.period)            # pulse clock samples, at most
        self.lengths = sorted({math.floor(OS * self.period), math.ceil(OS * self.period)})
        self.acc_starts, self.acc_keys = self.grid.seven_places(self.lengths)
        # The places that the tick pattern gives within SCAN_CYCLES of the
        # adoption (the accumulator's pattern drifts only slowly from there).
        found = set()
        for edge in range(OS * OS, OS * OS + SCAN_CYCLES):
            acc = ((edge - 2) * self.inc) % MOD
            found.update(self.acc_keys[bisect.bisect_right(self.acc_starts, acc) - 1])
        self.keys = sorted(found)
        self.tails = [(before, length) for before in range(1, math.floor(3 * self.period) + 1)
                      for length in range(1, min(self.limit, before) + 1)]
        self.idles = list(range(0, math.floor(3 * self.period) + 1))
        self.segments = []
        self.stats = {}

    def windows(self, key):
        """The high pulses on three consecutive tick samples of the start bit
        at ``key`` (place, start bit length) that are under two ticks: from
        the clock of the first to that of the third, at most ceil(2P) clock
        samples, ending a clock before the start bit does. (window: the
        first of the three, offset from the edge, clock samples)."""
        offsets, length = key[0][1], key[1]
        out = []
        for window in range(OS - 3):
            span = offsets[window + 2] - offsets[window]
            if span + 1 <= self.limit and offsets[window + 2] + 2 <= length:
                out.append((window, offsets[window], span + 1))
        return out

    def cases(self, fmt):
        """Every case of one format, by key, in a random order: (window,
        pulse offset, pulse clock samples, data bit 0, the stop pulse's
        clocks before the stop bit's end and clock samples, idle clocks)."""
        pools = {}
        for key in self.keys:
            pool = [(window, offset, length, bit0, before, tail_length, idle)
                    for window, offset, length in self.windows(key)
                    for bit0 in (1, 0) for before, tail_length in self.tails
                    for idle in self.idles]
            self.rng.shuffle(pool)
            pools[key] = pool
        return pools

    def build(self):
        """Every segment of the sweep."""
        for fmt in FORMATS:
            pools = self.cases(fmt)
            left = sum(len(pool) for pool in pools.values())
            while left:
                segment = self.segment(fmt, pools)
                left -= len(segment.expected) // 3
                self.segments.append(segment)

    def segment(self, fmt, pools):
        parity, two_stop = fmt
        cfg = ChCfg(enable=1, baud_inc=self.inc, data_bits=8, parity=parity, two_stop=two_stop,
                    trig_parity_en=1, trig_framing_en=1, trig_break_en=1, idle_gap=1)
        segment = Segment(fmt, cfg)
        width = 1 + 8 + (parity != PAR_NONE) + 1 + two_stop
        bit_clocks = OS * self.period
        # Before the first case: the line high from the reset on, no stop
        # sample before (tick index 0), no edge to release.
        before = (math.ceil(SEGMENT_LEAD_BITS * bit_clocks), 0, 1)
        for _ in range(SEGMENT_CASES):
            found = self.case(segment, pools, width, before)
            if found is None:
                break
            before = found
        segment.end = before[0] + math.ceil(SEGMENT_TAIL_BITS * bit_clocks)
        return segment

    def edges(self, t0_q, width):
        """The cycles in which the synchronized line shows the bit edges of a
        frame from t0 (rx_i, 32.32), and the end of its last bit."""
        return [-(-(t0_q + j * self.bit_q) >> 32) + 1 for j in range(width + 1)]

    def case(self, segment, pools, width, before):
        """One case after the line that ``before`` describes (the cycle from
        which the next frame may start, the tick index of the last stop sample
        of the frame before, the cycle from which the line has been high): the
        frame with the stop pulse (lead), ``idle`` clocks of idle line, the
        seven-sample frame and a clean frame right behind it, the lead frame
        as soon after the frame before as the place of the seven-sample
        frame's edge allows. Returns the same for the line after the case, or
        None when every case of the format is placed."""
        grid, fmt = self.grid, segment.fmt
        earliest, before_sample, before_high = before
        parity = fmt[0]
        if not any(pools.values()):
            return None
        # The seven-sample frame's edge e: the first cycle whose place has a
        # case left, late enough for the lead frame and the idle line.
        edge = earliest + self.idles[-1] + -(-width * self.bit_q >> 32) + 2
        acc = ((edge - 2) * self.inc) % MOD
        starts, keys_of, inc, key = self.acc_starts, self.acc_keys, self.inc, None
        for _ in range(SCAN_CYCLES):
            keys = keys_of[bisect.bisect_right(starts, acc) - 1]
            if keys:
                key = next((key for key in keys if pools.get(key)), None)
                if key is not None:
                    break
            edge += 1
            acc += inc
            if acc >= MOD:
                acc -= MOD
        else:
            raise AssertionError(f"no place with a case left within {SCAN_CYCLES} cycles")
        window, offset, length, bit0, tail_before, tail_length, idle = pools[key].pop()
        place, clocks = key
        # The sender's start time of the seven-sample frame: rx_i shows its
        # edge from cycle e - 1 (the synchronized line from e), a phase in the
        # clock period before, one that gives the start bit its length.
        first_phase = self.rng.randrange(len(EDGE_PHASES))
        for step in range(len(EDGE_PHASES)):
            phase = EDGE_PHASES[(first_phase + step) % len(EDGE_PHASES)]
            t0 = ((edge - 2) << 32) + (phase << 27)
            seven = self.edges(t0, width)
            if seven[0] == edge and seven[1] - edge == clocks:
                break
        else:
            raise AssertionError(f"no phase gives a start bit of {clocks} clocks at {edge}")
        lead_t0 = t0 - (idle << 32) - width * self.bit_q
        behind_t0 = t0 + width * self.bit_q
        lead, behind = self.edges(lead_t0, width), self.edges(behind_t0, width)
        assert lead[width] == edge - idle and lead[0] >= earliest, (lead, edge, idle, earliest)
        assert behind[0] == seven[width]
        datas = [self.rng.getrandbits(8), self.rng.getrandbits(8) & 0xFE | bit0,
                 self.rng.getrandbits(8)]
        tail = (lead[width] - tail_before, tail_length)
        pulse = (edge + offset, length)
        levels = [[0] + [(data >> k) & 1 for k in range(8)] +
                  ([parity_of(data, parity)] if parity != PAR_NONE else []) +
                  [1] * (width - 9 - (parity != PAR_NONE)) for data in datas]
        # The lead frame's last stop bit: its stop pulse's edge loads the
        # start-edge register, released by the high run before it, from the
        # end of the frame's last 0 bit. That run also passed the filter,
        # which a pulse under two ticks never flips back (spec 4.2), so no
        # completion here sets the filter and clears the lock (spec 4.3,
        # STOP1): the high runs alone decide the timestamps.
        high_from = lead[max(k for k, level in enumerate(levels[0]) if not level) + 1]
        assert lead[width - 1] <= tail[0] and lock_released(grid, high_from, tail[0]), \
            (key, tail, lead)
        # The seven-sample frame's start edge on the synchronized line: at
        # the pulse's end where the pulse begins on the edge.
        low_from = pulse[0] + length if offset == 0 else edge
        assert offset == 0 or not lock_released(grid, pulse[0], pulse[0] + length), key
        pulse_edge = not lock_released(grid, tail[0] + tail_length, low_from)
        stamp = tail[0] if pulse_edge else low_from
        # Spec 4.3 "Idle gap": ticks in HUNT with the filtered line high from
        # the cycle after the lead frame's last stop decision (the cycle after
        # its last stop sample tick, tick A + 8 (width - 1) + 6 for a clean
        # frame's first tick A) to the tick that made age 2, tick A' + 2 of
        # the timestamp's edge (the start's own at a clean start, gap_early
        # at any later one).
        lead_sample = grid.at_or_after(lead[0]) + OS * (width - 1) + 6
        idle_ticks = grid.at_or_after(stamp) + 2 - lead_sample
        gap = int(idle_ticks >= OS)
        # The lead frame behind the frame before it (the last case's clean
        # frame behind, or the reset): that frame's clean stop bits release
        # the lock, and the lead frame's gap flag counts the ticks from its
        # last stop sample; both frames follow a clean stop bit, so their
        # samples lie where their own edges put them.
        assert lock_released(grid, before_high, lead[0]), (before, lead)
        lead_gap = int(grid.at_or_after(lead[0]) + 2 - before_sample >= OS)
        # The frame behind: the seven-sample frame's samples lie at most a
        # tick before where its own edge puts them (spec 4.3's margins), so
        # fewer than OS ticks of HUNT come before the frame behind starts and
        # its gap flag is 0.
        seven_sample = grid.at_or_after(seven[0]) + OS * (width - 1) + 6 - 1
        assert grid.at_or_after(behind[0]) + 2 - seven_sample < OS, (seven, behind)
        # The seven-sample frame's stop bits are clean: the high run from its
        # last 0 bit releases the lock, and the frame behind takes its edge.
        seven_high = seven[max(k for k, level in enumerate(levels[1]) if not level) + 1]
        assert lock_released(grid, seven_high, behind[0])
        segment.frames += [(lead_t0, levels[0], width), (t0, levels[1], width),
                           (behind_t0, levels[2], width)]
        segment.pulses += [(tail[0] - 1, tail_length), (pulse[0] - 1, length)]
        segment.expected += [(datas[0], lead_gap, lead[0]), (datas[1], gap, stamp),
                             (datas[2], 0, behind[0])]
        segment.starts += [lead[0], edge, behind[0]]
        merged = idle == 0 and tail_before == tail_length
        # What kind of frame the seven-sample one is: whether the low run
        # before its pulse is long (spec 4.6; from the stop pulse's first
        # clock where that pulse reaches the start bit), and whether it
        # starts on a long start (spec 4.3): a long low run of the start bit
        # that ended before spec 4.2's filter passed it (the run before the
        # pulse, or the one after it where data bit 0 is high). The filter
        # may pass one of three tick samples or fewer, behind a stop pulse
        # that left its count short.
        low_start = tail[0] if merged else edge
        before_long = offset > 0 and run_is_long(self.inc, low_start, pulse[0] - 1)
        after_long = bit0 and run_is_long(self.inc, pulse[0] + length, seven[1] - 1)

        def level_at(cycle):
            if tail[0] <= cycle < tail[0] + tail_length:
                return 0
            if edge <= cycle < seven[1]:
                return int(pulse[0] <= cycle < pulse[0] + length)
            return 1

        long_start = bool(
            before_long and not filter_passes(grid, level_at, tail[0], pulse[0] - 1) or
            after_long and not filter_passes(grid, level_at, tail[0], seven[1] - 1))
        short_before = offset > 0 and not before_long
        case = {"window": window, "bit0": bit0, "stamp": "pulse edge" if pulse_edge else
                "own edge", "merged": merged, "idle": idle, "tail": (tail_before, tail_length),
                "pulse": (offset, length), "clocks": clocks, "long start": long_start,
                "short run before": short_before}
        segment.described += [("lead", case), ("seven", case), ("behind", case)]
        stats = self.stats.setdefault(format_name(*fmt), dict.fromkeys(STAT_KEYS, 0))
        for what, counted in zip(STAT_KEYS, (
                True, window == 2, long_start, long_start and window == 2, short_before,
                long_start and short_before, pulse_edge, long_start and pulse_edge, merged, gap,
                lead_gap)):
            stats[what] += bool(counted)
        behind_high = behind[max(k for k, level in enumerate(levels[2]) if not level) + 1]
        # The next frame from the cycle after this one's end on, so that the
        # sender's frames never overlap.
        return (behind[width] + 1, grid.at_or_after(behind[0]) + OS * (width - 1) + 6,
                behind_high)

    # -------------------------------------------------------- bench files
    def words(self):
        """The bench's three files' words, the segments spread over the lanes
        in turn: (lanes, frames, pulses), and per lane its segments."""
        by_lane = [self.segments[lane::LANES] for lane in range(LANES)]
        lanes, frames, pulses = [], [], []
        for segments in by_lane:
            lanes.append((len(frames) << 32) | len(pulses))
            for segment in segments:
                packed = segment.cfg.pack()
                frames += [KIND_SEGMENT << 60, packed >> 64, packed & ((1 << 64) - 1), self.bit_q]
                for t0, levels, width in segment.frames:
                    bits = sum(level << j for j, level in enumerate(levels))
                    frames += [(KIND_FRAME << 60) | (width << 56) | (bits << 40), t0]
                frames.append((KIND_END << 60) | segment.end)
                pulses += [(KIND_FRAME << 60) | (length << 52) | first
                           for first, length in segment.pulses]
                pulses.append(KIND_END << 60)
            frames.append(KIND_LAST << 60)
        assert len(frames) <= FRAME_WORDS and len(pulses) <= PULSE_WORDS, \
            (len(frames), len(pulses))
        return (lanes, frames, pulses), by_lane

    def transitions(self, segment, adopt):
        """rx_i of a segment as (segment cycle, level) changes, the cycle in
        which the first synchronizer flop holds it (the model's input)."""
        flips = {}
        for t0, levels, width in segment.frames:
            starts = [-(-(t0 + j * self.bit_q) >> 32) for j in range(width + 1)]
            level = 1
            for j in range(width + 1):
                new = levels[j] if j < width else 1
                if new != level:
                    flips[starts[j]] = flips.get(starts[j], 0) ^ 1
                    level = new
        for first, length in segment.pulses:
            for cycle in (first, first + length):
                flips[cycle] = flips.get(cycle, 0) ^ 1
        out, level = [], 1
        for cycle in sorted(flips):
            if flips[cycle]:
                level ^= 1
                out.append((adopt + cycle, level))
        return out


def write_words(path, words):
    data = array.array("Q", words)
    if sys.byteorder == "little":
        data.byteswap()
    with open(path, "wb") as out:
        data.tofile(out)


def read_records(path):
    """The bench's records: {(lane, segment): {"A": [(cycle, pend)], "F": [(cycle,
    frame)], "H": [cycle], "E": [cycle]}}."""
    out = {}
    with open(path) as records:
        for line in records:
            fields = line.split()
            item = out.setdefault((int(fields[0]), int(fields[1])),
                                  {"A": [], "F": [], "H": [], "E": []})
            kind, cycle = fields[2], int(fields[3])
            if kind == "A":
                item["A"].append((cycle, int(fields[4])))
            elif kind == "F":
                item["F"].append((cycle, int(fields[4], 16)))
            else:
                item[kind].append(cycle)
    return out


def frame_value(data, gap, ts):
    return Frame(ts=ts, data=data, gap=gap).pack()


def record_fields(value):
    frame = Frame.unpack(value)
    return (frame.data, frame.parity_err, frame.framing_err, frame.brk, frame.trigger, frame.gap,
            frame.ts)


def folder():
    """The job's folder (next to its results file), else a new one."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if results and os.path.isabs(results):
        path = pathlib.Path(results).parent / "play"
        path.mkdir(parents=True, exist_ok=True)
        return path
    return pathlib.Path(tempfile.mkdtemp(prefix="channel-sweep-"))


RUNS = [0]


async def play(dut, sweep):
    """Writes the sweep's files, plays them and returns the records and the
    segments by lane, with the CPU time of each step."""
    times = {}
    begin = time.process_time()
    (lanes, frames, pulses), by_lane = sweep.words()
    path = folder()
    for name, words in (("lanes", lanes), ("frames", frames), ("pulses", pulses)):
        write_words(path / f"{name}.bin", words)
    times["files"] = time.process_time() - begin
    RUNS[0] += 1
    name = str(path).encode()
    assert len(name) <= DIR_BYTES, name
    dut.dir_i.value = int.from_bytes(name, "big")
    dut.run_i.value = RUNS[0]
    begin = time.process_time()
    while dut.done_o.value.to_unsigned() != RUNS[0]:
        await ValueChange(dut.done_o)
    times["simulation"] = time.process_time() - begin
    begin = time.process_time()
    records = read_records(path / "records.txt")
    times["records read"] = time.process_time() - begin
    return records, by_lane, times


def check(sweep, records, by_lane, label):
    """Records against the frames sent, segment by segment. Returns, per case
    that is not as sent, (lane, segment, case index, the outcome of each of
    its three frames: "as sent", "lost", "wrong" (one record, not as sent)
    or "extra" (more than one), and for a frame not as sent its expected
    fields and the records near it), the hits and the adoption (cycle,
    cycle in which pend_i rose)."""
    failed, adopts, hits = [], set(), 0
    for lane, segments in enumerate(by_lane):
        for number, segment in enumerate(segments):
            item = records.get((lane, number))
            assert item and len(item["A"]) == 1 and len(item["E"]) == 1, \
                f"{label}: lane {lane} segment {number}: no adoption or end: {item}"
            adopt = item["A"][0][0]
            adopts.add(item["A"][0])
            hits += len(item["H"])
            want = [frame_value(data, gap, adopt + stamp + 1)
                    for data, gap, stamp in segment.expected]
            if [value for _, value in item["F"]] == want:
                continue
            # Which frames: the records by the frame in whose span (from its
            # start edge plus five bit times, t3_spans of the channel tests)
            # each became valid.
            reach = 5 * OS * sweep.period
            spans = [adopt + start + reach for start in segment.starts]
            received = [[] for _ in spans]
            for cycle, value in item["F"]:
                received[max(bisect.bisect_right(spans, cycle) - 1, 0)].append(value)
            for case in range(len(spans) // 3):
                outcome = []
                for index in range(3 * case, 3 * case + 3):
                    values = received[index]
                    if values == [want[index]]:
                        outcome.append(("as sent",))
                        continue
                    near = [(cycle, record_fields(value)) for cycle, value in item["F"]
                            if spans[index] - reach <= cycle < (spans + [math.inf] * 2)[index + 2]]
                    how = "lost" if not values else "wrong" if len(values) == 1 else "extra"
                    outcome.append((how, record_fields(want[index]), near))
                if any(result[0] != "as sent" for result in outcome):
                    failed.append((lane, number, case, outcome))
    assert len(adopts) == 1, f"{label}: adoptions (cycle, pend cycle) {sorted(adopts)[:4]}"
    return failed, hits, next(iter(adopts))


def failure_summary(by_lane, failed):
    """Counts of the cases not as sent. A case whose lead frame is not as
    sent follows, in nearly every case, one that was not either (the
    receiver resynchronizes on the next frames), so the cases whose lead
    frame is as sent are counted on their own: by kind and outcome, by the
    idle clocks before the seven-sample frame and by the stop pulse (clocks
    from its first to the stop bit's end, clock samples)."""
    first, by_idle, by_tail, after = {}, {}, {}, {}
    for lane, number, case, outcome in failed:
        segment = by_lane[lane][number]
        kind = segment.described[3 * case][1]
        if outcome[0][0] != "as sent":
            key = format_name(*segment.fmt)
            after[key] = after.get(key, 0) + 1
            continue
        key = (format_name(*segment.fmt), "pulse on the third to fifth" if kind["window"] == 2
               else f"window {kind['window']}", f"data bit 0 {kind['bit0']}",
               "long start" if kind["long start"] else "no long start", kind["stamp"],
               f"seven-sample frame {outcome[1][0]}", f"frame behind {outcome[2][0]}")
        first[key] = first.get(key, 0) + 1
        by_idle[kind["idle"]] = by_idle.get(kind["idle"], 0) + 1
        by_tail[kind["tail"]] = by_tail.get(kind["tail"], 0) + 1
    return (dict(sorted(first.items())), dict(sorted(by_idle.items())),
            dict(sorted(by_tail.items())), dict(sorted(after.items())))


def model_check(sweep, records, by_lane, label, count):
    """The design against the channel model on ``count`` segments of each
    format (fixed seed): adoption, every frame (the cycle it becomes valid
    and its fields) and every hit. Returns the differences, the model's long
    starts there by (base, state) and its reserves by outcome, the
    seven-sample frames of those segments whose long start the model and
    this test's classification (Sweep.case) give alike or not, and the
    cycles modelled."""
    rng = random.Random(f"{label}-model")
    chosen = {}
    for lane, segments in enumerate(by_lane):
        for number, segment in enumerate(segments):
            chosen.setdefault(segment.fmt, []).append((lane, number, segment))
    differences, long_by, alts_by, cycles = [], {}, {}, 0
    classified = {"both": 0, "this test only": 0, "model only": 0}
    for fmt in FORMATS:
        for lane, number, segment in rng.sample(chosen[fmt], min(count, len(chosen[fmt]))):
            item = records[(lane, number)]
            adopt, pend = item["A"][0]
            end = item["E"][0]
            model = RxModel(OS, ACC_W)
            model.set_cfg(pend, segment.cfg)
            frames = model.run(sweep.transitions(segment, adopt), end + 1, ts_of=lambda c: c + 1)
            cycles += end + 1
            want = [(frame.done_cycle + 1,
                     Frame(ts=frame.ts, data=frame.data, parity_err=frame.parity_err,
                           framing_err=frame.framing_err, brk=frame.brk, trigger=frame.trigger,
                           gap=frame.gap, capt=frame.capt).pack()) for frame in frames]
            want_hits = [frame.strobe_cycle for frame in frames if frame.trigger]
            where = f"{format_name(*fmt)} lane {lane} segment {number}"
            if model.adopt_cycles != [adopt]:
                differences.append(f"{where}: adoption in {adopt}, model {model.adopt_cycles}")
            if want != item["F"]:
                extra = sorted(set(item["F"]) - set(want))[:2]
                missing = sorted(set(want) - set(item["F"]))[:2]
                differences.append(
                    f"{where}: {len(item['F'])} records, model {len(want)}; records the model "
                    f"does not give {[(c, record_fields(v)) for c, v in extra]}, model frames "
                    f"the design does not give {[(c, record_fields(v)) for c, v in missing]}")
            if want_hits != item["H"]:
                differences.append(f"{where}: hit_o in {item['H'][:4]}, model {want_hits[:4]}")
            for _, base, state in model.long_starts:
                key = (base, STATE_NAMES[state])
                long_by[key] = long_by.get(key, 0) + 1
            for alt in getattr(model, "long_alts", []):
                alts_by[alt[2]] = alts_by.get(alt[2], 0) + 1
            # A long start belongs to the seven-sample frame whose start bit
            # and data bit 0 it comes in.
            model_long = {cycle - adopt for cycle, _, _ in model.long_starts}
            for index in range(1, len(segment.starts), 3):
                edge = segment.starts[index]
                by_model = any(edge <= cycle < edge + 2 * OS * sweep.period for cycle in model_long)
                by_test = segment.described[index][1]["long start"]
                if by_model or by_test:
                    which = "both" if by_model and by_test else \
                        "model only" if by_model else "this test only"
                    classified[which] += 1
    return (differences, dict(sorted(long_by.items())), dict(sorted(alts_by.items())),
            classified, cycles)


async def seven_stop_sweep(dut, tick):
    """The seven-sample start bits behind a stop-bit pulse at tick period
    ``tick`` clocks (baud_inc round(2^32 / tick)), in 8N1, 8E1, 8O1, 8N2, 8E2
    and 8O2, idle_gap 1, the parity, framing and break triggers on. Each case
    is three frames at the nominal rate: a frame whose last stop bit carries
    a low pulse under two ticks (1..ceil(2P) clock samples, from any clock of
    that bit's last floor(3P) up to its last clock), then 0..floor(3P) clocks
    of idle line, a frame whose start bit holds seven tick samples with a
    high pulse on three consecutive of them (from the clock of the first to
    that of the third, under two ticks), data bit 0 high and low, and a clean
    frame right behind it; every combination of these at every place in the
    tick pattern with such a start bit. Each case follows the last one's
    frame behind as soon as the place of its seven-sample frame's edge
    allows. Against the bytes sent: each frame gives one record, with its
    data, no parity error, framing error, break or trigger (no hit at all),
    the gap flag of spec 4.3's idle-gap rule, and the timestamp of spec 4.4's
    edge-lock rule: for the seven-sample frame the stop pulse's edge where
    the high run from its end to that frame's own edge leaves the lock set,
    else its own edge; for the others their own (ts one more than the cycle
    in which the synchronized line shows it, as in tb_ot_channel). Then a
    fixed-seed sample of the segments against the model, cycle for cycle."""
    label = f"T3 seven-sample start bit behind a stop-bit pulse, played, {OS}x, P {tick}"
    begin = time.process_time()
    sweep = Sweep(tick, f"channel-sweep-seven-stop-{tick}")
    sweep.build()
    built = time.process_time() - begin
    records, by_lane, times = await play(dut, sweep)
    begin = time.process_time()
    failed, hits, (adopt, pend) = check(sweep, records, by_lane, label)
    times["check"] = time.process_time() - begin
    frames = sum(len(segment.expected) for segment in sweep.segments)
    cycles = sum(segment.end for segment in sweep.segments)
    dut._log.info("%s: %d places in the tick pattern with a start bit of %d tick samples "
                  "((tick phase, clocks to its %d ticks from the edge on), start bit clocks): "
                  "%s; %d stop pulses (first clock 1..%d before the stop bit's end, 1..%d clock "
                  "samples), idle line of 0..%d clocks; %d segments on %d lanes, %d frames, %d "
                  "cycles of line; frames of each kind by format:", label, len(sweep.keys),
                  OS - 1, OS, sweep.keys, len(sweep.tails), sweep.tails[-1][0], sweep.limit,
                  sweep.idles[-1], len(sweep.segments), LANES, frames, cycles)
    for fmt in FORMATS:
        dut._log.info("%s, %s: %s", label, format_name(*fmt), sweep.stats[format_name(*fmt)])
    first, by_idle, by_tail, after = failure_summary(by_lane, failed)
    dut._log.info("%s: %d records, %d hits, adoption in cycle %d (pend_i from %d); %d cases not "
                  "as sent (data, flags, gap flag or timestamp), %d of them with the lead frame "
                  "as sent, by (format, pulse, data bit 0, long start, timestamp, outcome of "
                  "the seven-sample frame and of the frame behind): %s; those by idle clocks: "
                  "%s; by stop pulse (clocks from its first to the stop bit's end, clock "
                  "samples): %s; cases with the lead frame not as sent, by format: %s", label,
                  sum(len(item["F"]) for item in records.values()), hits, adopt, pend,
                  len(failed), sum(first.values()), first, by_idle, by_tail, after)
    for lane, number, case, outcome in failed[:4]:
        segment = by_lane[lane][number]
        dut._log.warning("%s: %s lane %d segment %d case %d (%s), sync start edges (relative "
                         "to the adoption) %s; per frame (outcome, sent (data, parity, framing, "
                         "break, trigger, gap, ts), records (valid from cycle, fields) near it): "
                         "%s", label, format_name(*segment.fmt), lane, number, case,
                         segment.described[3 * case][1], segment.starts[3 * case:3 * case + 3],
                         outcome)
    begin = time.process_time()
    differences, long_by, alts_by, classified, model_cycles = model_check(
        sweep, records, by_lane, label, MODEL_SEGMENTS)
    times["model"] = time.process_time() - begin
    for text in differences[:6]:
        dut._log.warning("%s: the design differs from the model: %s", label, text)
    dut._log.info("%s: %d segments (%d cycles) against the model, %d differ; the model's long "
                  "starts there by (base, state): %s, its start edges in reserve by outcome: "
                  "%s; seven-sample frames there on a long start by the model and by this "
                  "test's count: %s; CPU seconds: building the cases %.1f, %s", label,
                  MODEL_SEGMENTS * len(FORMATS), model_cycles, len(differences), long_by,
                  alts_by, classified, built,
                  {name: round(value, 1) for name, value in times.items()})
    assert not failed, f"{label}: {len(failed)} cases not as sent"
    assert not hits, f"{label}: {hits} hits"
    assert not differences, f"{label}: {len(differences)} segments differ from the model"
    assert all(sweep.stats[format_name(*fmt)]["long starts"] for fmt in FORMATS), \
        f"{label}: a format without a long start"
    assert all(sweep.stats[format_name(*fmt)]["stop pulse's edge as timestamp"] and
               sweep.stats[format_name(*fmt)]["stop pulse reaching the start bit"]
               for fmt in FORMATS), f"{label}: a format without a stop pulse's edge as timestamp"


# The tick periods of the sweep, under three clocks: from 2.02 to 2.1 a
# start bit of seven tick samples can have its first three within floor(2P)
# clocks of its edge, so that the low run before a pulse on its third to fifth
# is not long (spec 4.6) and the run after the pulse starts the frame; at 2.2
# and 2.6 the run before it is long, as at three clocks or more.


@only("seven_stop_a", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p02_os8(dut):
    """T3 at 8x, tick period 2.02 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.02)


@only("seven_stop_a", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p03_os8(dut):
    """T3 at 8x, tick period 2.03 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.03)


@only("seven_stop_a", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p05_os8(dut):
    """T3 at 8x, tick period 2.05 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.05)


@only("seven_stop_b", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p09_os8(dut):
    """T3 at 8x, tick period 2.09 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.09)


@only("seven_stop_b", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p1_os8(dut):
    """T3 at 8x, tick period 2.1 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.1)


@only("seven_stop_b", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p2_os8(dut):
    """T3 at 8x, tick period 2.2 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.2)


@only("seven_stop_b", timeout_time=1, timeout_unit="ms")
async def t3_seven_stop_play_2p6_os8(dut):
    """T3 at 8x, tick period 2.6 clocks: the seven-sample start bits behind a
    stop-bit pulse (seven_stop_sweep)."""
    await seven_stop_sweep(dut, 2.6)
