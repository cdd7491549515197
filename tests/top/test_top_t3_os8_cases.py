"""Target 3 at OVERSAMPLE 8 at the top level, in fixed cases: low pulses under two ticks in a
stop bit, on an idle line and before a start edge; high pulses in start bits, also on the third
to fifth of seven tick samples (the long start, spec 4.3); starts deferred by adoptions. Lines
bit-banged per cycle; tick samples against the settings' grid; records against the bytes sent
and their start edges, trig_o against the timing table, memory and trig_o against the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [
        {"name": "os8", "parameters": {"N_CH": 8, "OVERSAMPLE": 8, "ACC_W": 32, "PRE_DEPTH": 1,
                                       "BURST_LEN": 1, "MAX_OUTSTANDING": 1}},
    ],
    "timeout_s": 600,
}

import math
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model.ot_types import Record, pack_cfg
from probe_bench import ProbeBench, rec_str
from top_bench import ACC_W, OVERSAMPLE, TRIG_DELAY_AFTER_STOP_TICK as TRIG_DELAY
from test_top_start_edge import CycleDriver, on_whole_ns
from test_top_t3_stop import STOP_TICK, configure_channel0, drain_and_read_line

# Increments at ACC_W 32 (spec section 3): 8.020, 9.44 and 3.3 clocks a tick.
INC_8020, INC_944, INC_330 = 535_532_082, 454_975_349, 1_301_505_241
RING = (0, 32 * 1024)
FIRST_BYTE, FOLLOWER = 0x11, 0xA5
FRAME_BITS = 10             # 8N1
# Cycles are the records' timestamps: cfg_apply_i high in cycle -4, the
# channel adopts in -3, arm_i high from -1, so the timestamp of cycle 0 is 0
# (spec 4.4). rx_i of cycle n is rx_i sampled at the edge that ends it: the
# first flop's value in cycle n + 1, the synchronized line's in n + 2, so a
# tick in cycle n + 2 samples rx_i of cycle n.
APPLY_TS, ARM_TS = -4, -1


def edges_of(frames, bit_clocks):
    """[(edge, byte)] of bursts [(edge, bytes)] sent back to back."""
    return [(edge + index * FRAME_BITS * bit_clocks, byte) for edge, burst in frames
            for index, byte in enumerate(burst)]


def sender_line(frames, pulses, bit_clocks, end):
    """rx_i per cycle 0..end-1 of a sender at the nominal rate: bursts
    [(edge, bytes)] of 8N1 frames back to back, the first start edge at a
    real time ``edge`` in clocks and bit k of the burst from cycle
    ceil(edge + k bit_clocks) (the first sample after that bit's edge), high
    between bursts; then pulses [(first, last, level)]."""
    line = [1] * end
    for edge, byte in edges_of(frames, bit_clocks):
        levels = [0] + [(byte >> k) & 1 for k in range(8)] + [1]
        for k, level in enumerate(levels):
            for cycle in range(math.ceil(edge + k * bit_clocks),
                               math.ceil(edge + (k + 1) * bit_clocks)):
                line[cycle] = level
    for first, last, level in pulses:
        for cycle in range(first, last + 1):
            line[cycle] = level
    return line


def runs_of(line):
    """[(first cycle, level)] of each run after the initial high."""
    return [(cycle, level) for cycle, level in enumerate(line)
            if level != (line[cycle - 1] if cycle else 1)]


# Each case: the increment; the frames (start edge in clocks, byte) and the
# pulses; rx_i's runs where the case lists them (checked against the
# sender above); the tick samples of a window with their levels, the ticks
# each pulse covers (within the stop or start bit where the case names
# one) and those of any high run it names (its first and last cycle); the
# records (byte, timestamp) the bytes sent and their start edges give, each
# a hit with no flag; where the case gives them ("leads"), the ticks by
# which each frame's first stop sample tick may lie after the timing
# table's for the first tick of its start bit.
CASES = {
    # Data bit 7 of 0x5A leaves the filter low; the pulse on the stop bit's
    # third to fifth tick samples keeps the filter from passing its high.
    # Any edge in (4, 5] starts 0x11 in cycle 5; 0x5A's edge in (967.12,
    # 967.28] gives the runs listed.
    "stop_pulse_8p020": {
        "inc": INC_8020,
        "frames": [(4.5, [FIRST_BYTE]), (967.2, [0x5A, FOLLOWER])],
        "pulses": [(1568, 1584, 0)],
        "runs": [(968, 0), (1096, 1), (1160, 0), (1224, 1), (1353, 0), (1417, 1), (1481, 0),
                 (1545, 1), (1568, 0), (1585, 1), (1609, 0), (1673, 1), (1738, 0), (1802, 1),
                 (1866, 0), (1994, 1), (2058, 0), (2123, 1)],
        "runs_from": 900,
        "window": (1536, 1617),
        "ticks": [(1536, 0), (1544, 0), (1552, 1), (1560, 1), (1568, 0), (1576, 0), (1584, 0),
                  (1592, 1), (1600, 1), (1609, 0), (1617, 0)],
        "stop_bit": (1545, 1608),
        "pulse_ticks": [[1568, 1576, 1584]],
        "records": [(FIRST_BYTE, 5), (0x5A, 968), (FOLLOWER, 1609)],
    },
    # The same at 9.44: 0x5A's edge in (940.32, 940.8] puts its stop bit at
    # 1621..1695 and 0xA5 from 1696 (bit k from ceil(edge + 75.52 k)).
    "stop_pulse_9p44": {
        "inc": INC_944,
        "frames": [(4.5, [FIRST_BYTE]), (940.5, [0x5A, FOLLOWER])],
        "pulses": [(1649, 1667, 0)],
        "anchors": [(941, 0), (1621, 1), (1649, 0), (1668, 1), (1696, 0)],
        "window": (1621, 1695),
        "ticks": [(1630, 1), (1639, 1), (1649, 0), (1658, 0), (1667, 0), (1677, 1), (1686, 1)],
        "stop_bit": (1621, 1695),
        "pulse_ticks": [[1649, 1658, 1667]],
        "records": [(FIRST_BYTE, 5), (0x5A, 941), (FOLLOWER, 1696)],
    },
    # A pulse over the first three tick samples after the start edge.
    "start_pulse_3p3": {
        "inc": INC_330,
        "frames": [(82.5, [0x8D])],
        "pulses": [(86, 92, 1)],
        "runs": [(83, 0), (86, 1), (93, 0), (109, 1), (136, 0), (162, 1), (215, 0), (294, 1)],
        "runs_from": 0,
        "window": (82, 122),
        "ticks": [(82, 1), (86, 1), (89, 1), (92, 1), (96, 0), (99, 0), (102, 0), (105, 0),
                  (109, 1), (112, 1), (115, 1), (119, 1), (122, 1)],
        "start_bit": (83, 108),
        "pulse_ticks": [[86, 89, 92]],
        "records": [(0x8D, 83)],
    },
    # A pulse that leaves the first low tick sample in place and delays the
    # filter's flip; the re-qualification's low votes begin after it. The
    # low run before it (309..335, 26 clocks > 2P = 18.88) is long, so the
    # long start comes after tick 336 (A + 2) with base 2, before the flip.
    "start_pulse_9p44": {
        "inc": INC_944,
        "frames": [(308.1, [0x75])],
        "pulses": [(336, 354, 1)],
        "runs": [(309, 0), (336, 1), (355, 0), (384, 1), (460, 0), (535, 1), (611, 0), (686, 1),
                 (913, 0), (988, 1)],
        "runs_from": 0,
        "window": (308, 393),
        "ticks": [(308, 1), (317, 0), (327, 0), (336, 1), (346, 1), (355, 0), (365, 0), (374, 0),
                  (384, 1), (393, 1)],
        "start_bit": (309, 383),
        "pulse_ticks": [[336, 346]],
        "records": [(0x75, 309)],
    },
    # A start bit of seven tick samples (its edge on the clock after the
    # first tick of a nine-clock gap) with a pulse on exactly its third to
    # fifth: the filter's count goes 2, 1, 2, 3, 3, 2, 1 and back up in
    # data bit 0, so it never flips before data bit 0; with data bit 0
    # high only the long start starts the frame (spec 4.3): the low run
    # before the pulse (24 clock samples) is long, so the start comes after
    # the start bit's third tick with base 2, the timing of a clean start.
    # rx_i is the shape's synchronized line (0 from 4819, 1 from 4843, 0
    # from 4860, 1 from 4883, 0 from 5268, 1 from 5332, on a grid whose
    # nine-clock gap ends at 4827) two cycles earlier, the synchronizer's
    # latency, and one tick period earlier still, for this bench's grid,
    # whose gap ends at 4817: an edge in (4808, 4808.84] gives the runs
    # listed.
    "start_pulse_seven_8p020": {
        "inc": INC_8020,
        "frames": [(4808.5, [0xBF])],
        "pulses": [(4833, 4849, 1)],
        "runs": [(4809, 0), (4833, 1), (4850, 0), (4873, 1), (5258, 0), (5322, 1)],
        "runs_from": 0,
        "window": (4808, 4881),
        "ticks": [(4808, 1), (4817, 0), (4825, 0), (4833, 1), (4841, 1), (4849, 1), (4857, 0),
                  (4865, 0), (4873, 1), (4881, 1)],
        "start_bit": (4809, 4872),
        "start_samples": 7,
        "pulse_ticks": [[4833, 4841, 4849]],
        "records": [(0xBF, 4809)],
    },
    # The same shape in 0x8D (data bit 0 high, as in 0xBF), its edge in
    # (341.2, 341.52] (bit k from ceil(edge + 64.16 k)). The start bit
    # 342..405 holds the seven tick samples 349..397 (ticks 341 and 406 just
    # outside it); the pulse of 17 clock samples covers 365, 373 and 381.
    # The low run before it (342..364, 23 clock samples, 22 clocks > 2P =
    # 16.04) is long from 359, so the long start comes in the cycle after
    # tick 365 (A + 2) with base 2: placed as a clean start, its first stop
    # sample tick where the timing table puts it for the start edge.
    "start_pulse_seven_8d_8p020": {
        "inc": INC_8020,
        "frames": [(341.5, [0x8D])],
        "pulses": [(365, 381, 1)],
        "runs": [(342, 0), (365, 1), (382, 0), (406, 1), (470, 0), (534, 1), (663, 0),
                 (855, 1)],
        "runs_from": 0,
        "window": (341, 414),
        "ticks": [(341, 1), (349, 0), (357, 0), (365, 1), (373, 1), (381, 1), (389, 0),
                  (397, 0), (406, 1), (414, 1)],
        "start_bit": (342, 405),
        "start_samples": 7,
        "pulse_ticks": [[365, 373, 381]],
        "leads": (0,),
        "records": [(0x8D, 342)],
    },
    # At 9.44 clocks a tick: 0x75, its edge in (270, 270.32] (bit k from
    # ceil(edge + 75.52 k)). The start bit 271..345 holds the seven tick
    # samples 280..336 (ticks 270 and 346 just outside it); the pulse of 19
    # clock samples covers 299, 308 and 317. The low run before it (271..298,
    # 28 clock samples, 27 clocks > 2P = 18.88) is long from 290: the long
    # start after tick 299 (A + 2), base 2, as above.
    "start_pulse_seven_75_9p44": {
        "inc": INC_944,
        "frames": [(270.05, [0x75])],
        "pulses": [(299, 317, 1)],
        "runs": [(271, 0), (299, 1), (318, 0), (346, 1), (422, 0), (497, 1), (573, 0),
                 (648, 1), (875, 0), (950, 1)],
        "runs_from": 0,
        "window": (270, 355),
        "ticks": [(270, 1), (280, 0), (289, 0), (299, 1), (308, 1), (317, 1), (327, 0),
                  (336, 0), (346, 1), (355, 1)],
        "start_bit": (271, 345),
        "start_samples": 7,
        "pulse_ticks": [[299, 308, 317]],
        "leads": (0,),
        "records": [(0x75, 271)],
    },
    # An idle line: two low pulses of 17 clock samples (16 clocks from the
    # first to the last, under 2P = 16.04, so never long), the first on the
    # three tick samples 205, 213, 221 (from the clock of the first to the
    # clock of the third), the second on the two 253, 261, with exactly the
    # three high tick samples 229, 237, 245 between them. The filter never
    # passes either pulse and no long start arms: nothing is recorded and
    # trig_o stays low.
    "idle_pulses_8p020": {
        "inc": INC_8020,
        "frames": [],
        "pulses": [(205, 221, 0), (247, 263, 0)],
        "runs": [(205, 0), (222, 1), (247, 0), (264, 1)],
        "runs_from": 0,
        "window": (197, 269),
        "ticks": [(197, 1), (205, 0), (213, 0), (221, 0), (229, 1), (237, 1), (245, 1),
                  (253, 0), (261, 0), (269, 1)],
        "pulse_ticks": [[205, 213, 221], [253, 261]],
        "high_runs": [((222, 246), [229, 237, 245])],
        "records": [],
    },
    # One such pulse (220..236, on the two tick samples 221, 229; its last
    # clock the one before tick 237), a high run of exactly the three tick
    # samples 237, 245, 253 (from the clock of the first to the clock of the
    # third, no clock beyond them), then 0x8D with its edge in (253.2,
    # 253.52]. The high run is not one the filter passes, so the edge
    # register stays locked from the pulse's edge (spec 4.4: high_early 0,
    # high_ticks 3 only in the cycle the start bit is already low): the
    # pulse's edge, less than three ticks before the start edge, is the
    # frame's start edge and timestamp. The filter flips on the start bit's
    # third tick sample, 277 (E), seven ticks after the pulse's first tick
    # sample 221: age 7, est = min(7, max(4, 5)) = 5, so the samples are
    # placed for tick E - 5 = 237, three ticks before the start bit's first
    # tick 261 (spec 4.3, margins: -3..0 for a low pulse on an idle line
    # just before the edge); the data bits are clean and hold.
    "idle_pulse_then_8d_8p020": {
        "inc": INC_8020,
        "frames": [(253.5, [0x8D])],
        "pulses": [(220, 236, 0)],
        "runs": [(220, 0), (237, 1), (254, 0), (318, 1), (382, 0), (446, 1), (575, 0),
                 (767, 1)],
        "runs_from": 0,
        "window": (213, 277),
        "ticks": [(213, 1), (221, 0), (229, 0), (237, 1), (245, 1), (253, 1), (261, 0),
                  (269, 0), (277, 0)],
        "pulse_ticks": [[221, 229]],
        "high_runs": [((237, 253), [237, 245, 253])],
        "leads": (-3,),
        "records": [(0x8D, 220)],
    },
}


class LineRun:
    """A case's run on channel 0 (drive_line): the bench, its global
    settings and channel settings, the cycles of the configuration's apply
    and of the arm, ts_zero the cycle whose timestamp is 0, and what the
    drain read back (drain_and_read_line): its end cycle, the line as
    recorded, the tick cycles and each byte's first low tick sample."""

    def sample_cycle(self, stamp):
        """The bench's cycle of rx_i of timestamp ``stamp``: the cycle that
        the sampling edge starts."""
        return self.ts_zero + stamp + 1

    def rx_at(self, stamp):
        """rx_i of timestamp ``stamp`` as recorded."""
        return self.meta.at(self.sample_cycle(stamp))

    def check_recorded(self, name, line, whose):
        """rx_i as recorded is ``line`` (``whose``: where it comes from) and
        does not change after it up to the end."""
        recorded = [self.rx_at(stamp) for stamp in range(len(line))]
        assert recorded == line, f"{name}: rx_i as recorded differs from the {whose} in " \
            f"cycles {[c for c, (r, s) in enumerate(zip(recorded, line)) if r != s][:8]}"
        assert self.meta.next_change_after(self.sample_cycle(len(line))) > self.end_cycle, \
            f"{name}: rx_i not high from cycle {len(line)} to the end"

    def window_ticks(self, name, case):
        """The timestamps of the rx_i cycles the ticks sample, checked to be,
        with their levels, the case's "ticks" in its "window"."""
        tick_stamps = [tick - self.ts_zero - 2 for tick in self.ticks]
        first, last = case["window"]
        seen = [(stamp, self.rx_at(stamp)) for stamp in tick_stamps if first <= stamp <= last]
        assert seen == case["ticks"], f"{name}: tick samples {seen}, the case's {case['ticks']}"
        return tick_stamps


async def drive_line(dut, name, inc, runs, edges, applies=()):
    """Channel 0 at increment ``inc`` (configure_channel0: 8N1, every frame a
    hit, pre_depth 1, PULSE mode, the ring RING), armed so that the
    configuration's apply falls in timestamp APPLY_TS; rx_i the runs
    [(timestamp, level)] cycle by cycle, cfg_apply_i high in the timestamps
    of ``applies`` [(timestamp, channel 0's pattern byte 0)]
    (apply_in_cycles); then eight bit times and the drain, with the start
    edges ``edges`` {byte: timestamp of its first low cycle}. Returns the
    LineRun."""
    run = LineRun()
    run.bench = bench = ProbeBench(dut, f"top-t3-os8-{name}")
    await on_whole_ns()
    await bench.start()
    run.glb, inc_from = await configure_channel0(bench, baud_inc=inc, ring=RING)
    run.apply_cycle, run.chans, _ = bench.apply_log[-1]
    run.arm_cycle = run.apply_cycle + ARM_TS - APPLY_TS
    run.ts_zero = run.arm_cycle + 1
    if applies:
        cocotb.start_soon(apply_in_cycles(bench, run.chans, run.glb,
                                          [(run.ts_zero + stamp, byte)
                                           for stamp, byte in applies]))
    driver = CycleDriver(bench)
    driver.set_arm(run.arm_cycle, 1)
    for stamp, level in runs:
        driver.put("line0_i", run.sample_cycle(stamp), level)
    await driver.run()
    assert bench.arm_log[-1] == (run.arm_cycle, 1)
    starts = {byte: run.sample_cycle(stamp) for byte, stamp in edges.items()}
    # Eight bit times more than the drain's three: a frame the receiver
    # would start on the line's last change completes before the end.
    await ClockCycles(dut.clk_i, round(8 * OVERSAMPLE * ((1 << ACC_W) / inc)))
    run.end_cycle, run.meta, _, run.ticks, run.first_tick = await drain_and_read_line(
        bench, inc_from, starts, baud_inc=inc)
    return run


def check_records(bench, glb, wr_ptr, wrapped, name, records):
    """Memory holds exactly ``records`` [(byte, timestamp)] of channel 0,
    every field: each a hit with no flag. Returns the records read."""
    got = bench.read_ring(glb, wr_ptr, wrapped)
    want = [Record(channel=0, data=byte, ts=stamp, trigger=1) for byte, stamp in records]
    assert [Record.unpack(rec) for rec in got] == want, (
        f"{name}: records [{', '.join(rec_str(rec) for rec in got)}]: expected "
        f"[{', '.join(rec_str(rec.pack()) for rec in want)}] (the bytes sent, each a hit with no "
        f"flag, stamped with its start edge)")
    return got


async def run_case(dut, name):
    """Channel 0 at the case's increment, 8N1, every frame a hit, pre_depth
    1, PULSE mode, a 32 KB ring at 0, memory always ready; rx_i as the case
    gives it. Memory: the bytes sent, each a hit with no flag, stamped with
    its start edge (spec 4.4), and nothing for a line with no frame; trig_o
    one clock per frame, TRIG_DELAY clocks after its first stop sample tick
    as the models place it, and low throughout without a frame; memory and
    trig_o cycle by cycle against the models."""
    case = CASES[name]
    inc = case["inc"]
    tick_clocks = (1 << ACC_W) / inc
    bit_clocks = OVERSAMPLE * tick_clocks
    edges = edges_of(case["frames"], bit_clocks)
    sent = [byte for _, byte in edges]
    pulses = case["pulses"]
    # The line to a bit time after the last frame's stop bit or pulse.
    end = max([math.ceil(edge + (FRAME_BITS + 1) * bit_clocks) for edge, _ in edges]
              + [math.ceil(last + 1 + bit_clocks) for _, last, _ in pulses])
    line = sender_line(case["frames"], pulses, bit_clocks, end)
    runs = runs_of(line)
    # The listed rx_i is that of a sender at the nominal rate.
    if "runs" in case:
        listed = [run for run in runs if run[0] >= case["runs_from"]]
        assert listed == case["runs"], f"{name}: the sender's runs {listed}, the case's " \
            f"{case['runs']}"
    for cycle, level in case.get("anchors", ()):
        assert line[cycle] == level and line[cycle - 1] != level, \
            f"{name}: the sender's rx_i does not change to {level} in cycle {cycle}"

    run = await drive_line(dut, name, inc, runs, {byte: math.ceil(edge) for edge, byte in edges})
    bench, glb, apply_cycle, arm_cycle = run.bench, run.glb, run.apply_cycle, run.arm_cycle
    ts_zero, end_cycle, ticks, first_tick = run.ts_zero, run.end_cycle, run.ticks, run.first_tick

    # The stimulus is the one meant, on the recorded line: rx_i cycle by
    # cycle, the tick samples of the window with their levels (the grid the
    # settings give from the arm), and the ticks each pulse and high run
    # covers.
    run.check_recorded(name, line, "sender's")
    assert run.rx_at(len(line)) == 1, f"{name}: rx_i not high from cycle {len(line)} to the end"
    tick_stamps = run.window_ticks(name, case)
    bit = case.get("stop_bit") or case.get("start_bit")
    in_bit = [stamp for stamp in tick_stamps if bit is None or bit[0] <= stamp <= bit[1]]
    assert len(case["pulse_ticks"]) == len(pulses)
    for (pulse_first, pulse_last, _), want_ticks in zip(pulses, case["pulse_ticks"]):
        covered = [stamp for stamp in in_bit if pulse_first <= stamp <= pulse_last]
        assert covered == want_ticks, \
            f"{name}: the pulse {pulse_first}..{pulse_last} covers tick samples {covered}"
        dut._log.info("%s: %.3f clocks a tick, 2P = %.2f; pulse %d..%d (%d clock samples) on "
                      "tick samples %s; timestamps of cycles from %d", name, tick_clocks,
                      2 * tick_clocks, pulse_first, pulse_last, pulse_last - pulse_first + 1,
                      covered, ts_zero)
    if bit is not None:
        covered = case["pulse_ticks"][0]
        samples = 7 if "stop_bit" in case else case.get("start_samples")
        if samples is not None:
            assert len(in_bit) == samples and covered == in_bit[2:5], \
                f"{name}: {'stop' if 'stop_bit' in case else 'start'} bit tick samples " \
                f"{in_bit}, pulse on {covered}"
        dut._log.info("%s: the %s bit %d..%d holds tick samples %s", name,
                      "stop" if "stop_bit" in case else "start", bit[0], bit[1], in_bit)
    for (run_first, run_last), want_ticks in case.get("high_runs", ()):
        assert all(line[c] for c in range(run_first, run_last + 1)) and \
            not line[run_first - 1] and not line[run_last + 1], \
            f"{name}: rx_i is not high exactly in {run_first}..{run_last}"
        covered = [stamp for stamp in tick_stamps if run_first <= stamp <= run_last]
        assert covered == want_ticks, \
            f"{name}: the high run {run_first}..{run_last} covers tick samples {covered}"

    # The design against the models first (memory, trig_o, the bus), so that
    # records not as sent are the models' as well.
    wr_ptr, wrapped = int(dut.wr_ptr_o.value), int(dut.wrap_o.value)
    pred = bench.predict(end_cycle)
    session = pred.sessions[-1]
    assert session.arm_cycle == arm_cycle, \
        f"{name}: the model's arm in cycle {session.arm_cycle}, arm_i rose in {arm_cycle}"
    assert apply_cycle + 1 in pred.adopt_cycles[0], \
        f"{name}: channel 0 adopts in {pred.adopt_cycles[0]}, not in timestamp -3"
    bench.check_ring(glb, session.expected, wr_ptr, wrapped, name)
    bench.check_trig(pred, session.arm_cycle)
    bench.check_axi()

    # The requirement's values: every field of every record in memory.
    got = check_records(bench, glb, wr_ptr, wrapped, name, case["records"])
    assert int(dut.ovf_o.value) == 0 and int(dut.bus_err_o.value) == 0, \
        f"{name}: ovf_o {int(dut.ovf_o.value)}, bus_err_o {int(dut.bus_err_o.value)}"

    # trig_o: one clock per frame (PULSE), TRIG_DELAY clocks after the first
    # stop sample tick the model places; that tick as the timing table of
    # spec 4.3 places it from the frame's own start edge (its first tick,
    # whatever it samples), +0..+2 ticks for a pulse in the start bit
    # (spec 4.3, margins), or the case's own placement.
    frames = pred.frames[0]
    assert [f.data for f in frames] == sent, \
        f"{name}: the model's frames {[hex(f.data) for f in frames]}, sent {[hex(b) for b in sent]}"
    stop_ticks = [f.stop_tick_cycle for f in frames]
    leads = case.get("leads", (0, 1, 2) if "start_bit" in case else (0,))
    lates = []
    for frame in frames:
        late = ticks.index(frame.stop_tick_cycle) - first_tick[frame.data] - STOP_TICK
        lates.append(late)
        assert late in leads, (
            f"{name}: the model's first stop sample tick of {frame.data:#x} in cycle "
            f"{frame.stop_tick_cycle}, {late} ticks from the timing table's for its start edge")
    trig = bench.levels("trig_o", end_cycle)
    rises = [n for n in range(1, end_cycle + 1) if trig[n] and not trig[n - 1]]
    want_rises = [tick + TRIG_DELAY for tick in stop_ticks]
    assert rises == want_rises and all(not trig[n + 1] for n in rises), (
        f"{name}: trig_o rises at {rises}, expected one clock at {want_rises} ({TRIG_DELAY} "
        f"after the first stop sample ticks {stop_ticks})")
    assert not stop_ticks or end_cycle > stop_ticks[-1] + 2 * TRIG_DELAY
    dut._log.info("%s: records %s; first stop sample ticks at timestamps %s, %s ticks from the "
                  "timing table's", name, [rec_str(rec) for rec in got],
                  [t - ts_zero for t in stop_ticks], lates)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_stop_pulse_8p020(dut):
    """8.020 clocks a tick: 0x11; 0x5A with a low pulse of 17 clock samples on its stop bit's
    third to fifth tick samples; 0xA5 right behind. Records 0x11, 0x5A, 0xA5 at 5, 968, 1609."""
    await run_case(dut, "stop_pulse_8p020")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_stop_pulse_9p44(dut):
    """9.44 clocks a tick: as at 8.020, the pulse of 19 clock samples. Records at 5, 941,
    1696."""
    await run_case(dut, "stop_pulse_9p44")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_pulse_3p3(dut):
    """3.3 clocks a tick: 0x8D with a high pulse of 7 clock samples on the three tick samples
    after its start edge. Record 0x8D at 83."""
    await run_case(dut, "start_pulse_3p3")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_pulse_9p44(dut):
    """9.44 clocks a tick: 0x75 with a high pulse of 19 clock samples on its start bit's third
    and fourth tick samples. Record 0x75 at 309."""
    await run_case(dut, "start_pulse_9p44")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_pulse_seven_8p020(dut):
    """8.020 clocks a tick: 0xBF with a start bit of seven tick samples and a high pulse of 17
    clock samples on exactly its third to fifth, where the filter does not flip before data bit
    0 and the long start starts the frame. Record 0xBF at 4809, as sent."""
    await run_case(dut, "start_pulse_seven_8p020")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_pulse_seven_8d_8p020(dut):
    """8.020 clocks a tick: 0x8D with a start bit of seven tick samples (342..405) and a high
    pulse of 17 clock samples (365..381) on exactly its third to fifth; data bit 0 high. The
    long start, placed as a clean start: record 0x8D at 342, a hit, no flag."""
    await run_case(dut, "start_pulse_seven_8d_8p020")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_pulse_seven_75_9p44(dut):
    """9.44 clocks a tick: 0x75 with a start bit of seven tick samples (271..345) and a high
    pulse of 19 clock samples (299..317) on exactly its third to fifth; data bit 0 high. The
    long start, placed as a clean start: record 0x75 at 271, a hit, no flag."""
    await run_case(dut, "start_pulse_seven_75_9p44")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_idle_pulses_8p020(dut):
    """8.020 clocks a tick, an idle line: low pulses of 17 clock samples on three tick samples
    and then on two, three high tick samples apart, under the two tick periods of the low-run
    measure. No record; trig_o never rises."""
    await run_case(dut, "idle_pulses_8p020")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_idle_pulse_then_8d_8p020(dut):
    """8.020 clocks a tick: a low pulse of 17 clock samples (220..236, two tick samples), a high
    run of exactly three tick samples, then 0x8D. Record 0x8D stamped 220, the pulse's edge (a
    pulse less than three ticks before the start edge makes the start edge), a hit, no flag;
    its samples three ticks early, as the estimate places them."""
    await run_case(dut, "idle_pulse_then_8d_8p020")


# ----------------------------------------------------------------------------
# Cases with rx_i given cycle by cycle (each also the line of a sender at the
# nominal rate with its pulses put in). At 2.1 clocks a tick: 0xA5 and 0x8D
# back to back, a one-sample low pulse in 0xA5's stop bit and a high pulse on
# the third to fifth of the seven tick samples of 0x8D's start bit, data bit
# 0 high. At 2.0 and 3.1 clocks a tick: 0x55 with a low pulse under two ticks
# in data bit 0, its start held by adoptions that change channel 0's pattern
# byte 0 (mask 0: every frame still a hit), the first in the cycle after the
# filter's flip, where the start would come. At 2.09 and 2.6 clocks a tick:
# 0xA5 with a low pulse under two ticks in its stop bit, then 0x8D right
# behind it or after three or four clocks of idle line, with a high pulse on
# the third to fifth of the seven tick samples of its start bit, data bit 0
# high: the long start places 0x8D for its own edge (spec 4.3, "Which edge Y
# is"), and its timestamp is the stop pulse's edge, as the high line between
# that pulse and the start bit does not release the edge lock (spec 4.4).
INC_2P1, INC_2P0, INC_3P1 = 2_045_222_522, 2_147_483_648, 1_385_473_321
INC_2P09, INC_2P6 = 2_055_008_276, 1_651_910_498

# Each case: the increment; rx_i's runs [(first cycle, level)] after the
# initial high, and the sender and pulses that give them; the real start
# edge (first low cycle) of each byte; the tick samples of a window with
# their levels; bits [(what, (first, last cycle), its tick samples, the pulse
# in it, the tick samples the pulse covers)]; the configuration applies
# [(cycle, channel 0's pattern byte 0)] after the one in cycle -4, and for
# those the filter's flip (the tick cycle), the adoption cycles and the start
# cycle; the records (byte, timestamp), each a hit with no flag. Where the
# case gives them ("lock"), the high run before the stop pulse that clears
# the edge lock and the high runs after it [((first, last cycle), their tick
# samples)] that do not (spec 4.4); the records' timestamps are then also
# worked out from rx_i by that rule (edge_register).
LINE_CASES = {
    # The stop-bit pulse's edge (212) is the start edge: the filter had
    # passed 0xA5's high data bit 7 and stop bit (edge_lock clear), the one
    # high sample 213 after it clears no lock, so the real edge 214 replaces
    # nothing (spec 4.4: a low pulse less than three ticks before the real
    # edge makes the pulse's edge the timestamp). The samples follow the
    # real edge B, whose first tick samples 215 (spec 4.3, long start after
    # tick B + 7).
    "seven_start_behind_stop_pulse_2p1": {
        "inc": INC_2P1,
        "frames": [(45.07, [0xA5, 0x8D])],
        "pulses": [(212, 212, 0), (219, 223, 1)],
        "runs": [(46, 0), (62, 1), (79, 0), (96, 1), (113, 0), (146, 1), (163, 0), (180, 1),
                 (212, 0), (213, 1), (214, 0), (219, 1), (224, 0), (230, 1), (247, 0),
                 (264, 1), (298, 0), (348, 1)],
        "edges": {0xA5: 46, 0x8D: 214},
        "window": (209, 232),
        "ticks": [(209, 1), (211, 1), (213, 1), (215, 0), (217, 0), (219, 1), (221, 1),
                  (223, 1), (225, 0), (227, 0), (230, 1), (232, 1)],
        "bits": [("0xA5's stop bit", (197, 213), [198, 200, 202, 204, 206, 209, 211, 213],
                  (212, 212), []),
                 ("0x8D's start bit", (214, 229), [215, 217, 219, 221, 223, 225, 227],
                  (219, 223), [219, 221, 223])],
        "applies": [],
        "records": [(0xA5, 46), (0x8D, 212)],
    },
    # The filter flips on the tick of 56 (the start bit's third low tick
    # sample, 54, with the clock before its first, 49, low): the start
    # would come in 57, where the apply of 56 is adopted. The start, in 58
    # (a tick), is placed as one in 57: data bit 0 votes tick samples 70..78
    # (indices 2..6), three high.
    "start_deferred_by_adoption_2p0": {
        "inc": INC_2P0,
        "frames": [(48.38, [0x55])],
        "pulses": [(72, 75, 0)],
        "runs": [(49, 0), (65, 1), (72, 0), (76, 1), (81, 0), (97, 1), (113, 0), (129, 1),
                 (145, 0), (161, 1), (177, 0), (193, 1)],
        "edges": {0x55: 49},
        "window": (44, 82),
        "ticks": [(44, 1), (46, 1), (48, 1), (50, 0), (52, 0), (54, 0), (56, 0), (58, 0),
                  (60, 0), (62, 0), (64, 0), (66, 1), (68, 1), (70, 1), (72, 0), (74, 0),
                  (76, 1), (78, 1), (80, 1), (82, 0)],
        "bits": [("data bit 0", (65, 80), [66, 68, 70, 72, 74, 76, 78, 80], (72, 75),
                  [72, 74])],
        "applies": [(56, 0x055)],
        "flip": 56,
        "adoptions": [57],
        "start": 58,
        "records": [(0x55, 49)],
    },
    # The flip on the tick of 85 (tick samples 77, 80, 83 low, and the clock
    # 76 before them): the start would come in 86. Applies in 85 and 86 give
    # adoptions in 86 and 87 (in HUNT, no tick in either); the start comes
    # in 88, a tick.
    "start_deferred_twice_3p1": {
        "inc": INC_3P1,
        "frames": [(74.4, [0x55])],
        "pulses": [(110, 116, 0)],
        "runs": [(75, 0), (100, 1), (110, 0), (117, 1), (125, 0), (149, 1), (174, 0), (199, 1),
                 (224, 0), (249, 1), (273, 0), (298, 1)],
        "edges": {0x55: 75},
        "window": (71, 127),
        "ticks": [(71, 1), (74, 1), (77, 0), (80, 0), (83, 0), (86, 0), (90, 0), (93, 0),
                  (96, 0), (99, 0), (102, 1), (105, 1), (108, 1), (111, 0), (114, 0),
                  (117, 1), (121, 1), (124, 1), (127, 0)],
        "bits": [("data bit 0", (100, 124), [102, 105, 108, 111, 114, 117, 121, 124],
                  (110, 116), [111, 114])],
        "applies": [(85, 0x055), (86, 0x000)],
        "flip": 85,
        "adoptions": [86, 87],
        "start": 88,
        "records": [(0x55, 75)],
    },
    # 0x8D right behind 0xA5 (its stop bit 200..216). The one-sample low
    # pulse 215 falls between the tick samples 214 and 216; the line had
    # been high since 183 (edge_lock clear), so its edge loads the edge
    # register, and the one high sample 216 after it (one tick sample)
    # releases nothing: 0x8D's own edge 217 (B, first tick 218) replaces
    # nothing, and 215 is the start edge and the timestamp (spec 4.4). The
    # low run before the start bit's pulse (217..221, 4 clocks, under 2P =
    # 4.18) is not long, the one after it (227..232) is: it begins at the
    # pulse's end, a third falling edge, so the long start comes after tick
    # 233 (B + 7) with lbase = next_age = 7, to DATA, the tick sample of
    # B + 6 (231) being 0 (spec 4.3, "Which edge Y is"): placed for B.
    "seven_start_right_behind_stop_pulse_2p09": {
        "inc": INC_2P09,
        "frames": [(48.98, [0xA5, 0x8D])],
        "pulses": [(215, 215, 0), (222, 226, 1)],
        "runs": [(49, 0), (66, 1), (83, 0), (100, 1), (116, 0), (150, 1), (167, 0), (183, 1),
                 (215, 0), (216, 1), (217, 0), (222, 1), (227, 0), (233, 1), (250, 0),
                 (267, 1), (300, 0), (350, 1)],
        "edges": {0xA5: 49, 0x8D: 217},
        "window": (209, 233),
        "ticks": [(210, 1), (212, 1), (214, 1), (216, 1), (218, 0), (220, 0), (222, 1),
                  (224, 1), (226, 1), (228, 0), (231, 0), (233, 1)],
        "bits": [("0xA5's stop bit", (200, 216), [201, 203, 205, 208, 210, 212, 214, 216],
                  (215, 215), []),
                 ("0x8D's start bit", (217, 232), [218, 220, 222, 224, 226, 228, 231],
                  (222, 226), [222, 224, 226])],
        "lock": {"clear": (183, 214),
                 "held": [((216, 216), [216]), ((222, 226), [222, 224, 226])]},
        "applies": [],
        "records": [(0xA5, 49), (0x8D, 215)],
    },
    # Three clocks of idle line (249..251) between 0xA5's stop bit (228..248)
    # and 0x8D. The stop pulse 241..246 (5 clocks, under 2P = 5.2) lies on
    # exactly the tick samples 241, 244, 246, from the clock of the first to
    # that of the third: the filter does not pass it, and the stop sample's
    # votes (233..244) read 1. Its edge loads the edge register (the line high
    # since 207); the high run 247..251 holds the two tick samples 249 and
    # 251, and the third, 254, is already low: the lock holds, 0x8D's edge 252
    # (B, first tick 254) replaces nothing, and 241 is the start edge and the
    # timestamp (spec 4.4). The start bit's first low run (252..258, 6 clocks)
    # is long: the long start comes after tick 259 (B + 2) with next_age 2 and
    # age 7 (A the tick sample 241), placed for B with A in reserve; the
    # re-qualification on tick B + 6 (270) votes 1, 1, 1, 0, 0, the pulse a
    # bare run (the clocks 258 and 265 low), so 0: the frame stays at B.
    "seven_start_idle3_behind_stop_pulse_2p6": {
        "inc": INC_2P6,
        "frames": [(40.1, [0xA5]), (251.1, [0x8D])],
        "pulses": [(241, 246, 0), (259, 264, 1)],
        "runs": [(41, 0), (61, 1), (82, 0), (103, 1), (124, 0), (165, 1), (186, 0), (207, 1),
                 (241, 0), (247, 1), (252, 0), (259, 1), (265, 0), (272, 1), (293, 0),
                 (314, 1), (356, 0), (418, 1)],
        "edges": {0xA5: 41, 0x8D: 252},
        "window": (236, 272),
        "ticks": [(236, 1), (238, 1), (241, 0), (244, 0), (246, 0), (249, 1), (251, 1),
                  (254, 0), (257, 0), (259, 1), (262, 1), (264, 1), (267, 0), (270, 0),
                  (272, 1)],
        "bits": [("0xA5's stop bit", (228, 248), [228, 231, 233, 236, 238, 241, 244, 246],
                  (241, 246), [241, 244, 246]),
                 ("0x8D's start bit", (252, 271), [254, 257, 259, 262, 264, 267, 270],
                  (259, 264), [259, 262, 264])],
        "lock": {"clear": (207, 240),
                 "held": [((247, 251), [249, 251]), ((259, 264), [259, 262, 264])]},
        "applies": [],
        "records": [(0xA5, 41), (0x8D, 241)],
    },
    # Four clocks of idle line (198..201) between 0xA5's stop bit (181..197)
    # and 0x8D. The one-sample low pulse 196 falls between the tick samples
    # 195 and 197; its edge loads the edge register (the line high since
    # 164). The high run 197..201 holds exactly the three tick samples 197,
    # 199, 201, from its first clock to its last and no clock beyond them
    # (high_early 0, high_ticks 3 only in the cycle the start bit is already
    # low): the lock holds, 0x8D's edge 202 (B, first tick 203) replaces
    # nothing, and 196 is the start edge and the timestamp (spec 4.4). The
    # start bit's first low run (202..207, 5 clocks) is long: the long start
    # comes after tick 208 (B + 2) with next_age 2 and age 5, to START placed
    # for B; the re-qualification on tick B + 6 (216) votes the pulse's bare
    # run and two lows, 0.
    "seven_start_idle4_behind_stop_pulse_2p09": {
        "inc": INC_2P09,
        "frames": [(29.82, [0xA5]), (201.12, [0x8D])],
        "pulses": [(196, 196, 0), (208, 212, 1)],
        "runs": [(30, 0), (47, 1), (64, 0), (80, 1), (97, 0), (131, 1), (147, 0), (164, 1),
                 (196, 0), (197, 1), (202, 0), (208, 1), (213, 0), (218, 1), (235, 0),
                 (252, 1), (285, 0), (335, 1)],
        "edges": {0xA5: 30, 0x8D: 202},
        "window": (193, 218),
        "ticks": [(193, 1), (195, 1), (197, 1), (199, 1), (201, 1), (203, 0), (205, 0),
                  (208, 1), (210, 1), (212, 1), (214, 0), (216, 0), (218, 1)],
        "bits": [("0xA5's stop bit", (181, 197), [183, 185, 187, 189, 191, 193, 195, 197],
                  (196, 196), []),
                 ("0x8D's start bit", (202, 217), [203, 205, 208, 210, 212, 214, 216],
                  (208, 212), [208, 210, 212])],
        "lock": {"clear": (164, 195),
                 "held": [((197, 201), [197, 199, 201]), ((208, 212), [208, 210, 212])]},
        "applies": [],
        "records": [(0xA5, 30), (0x8D, 196)],
    },
}


def edge_register(line, tick_stamps, first, last):
    """The values the edge register of spec 4.4 holds in rx_i cycles
    first..last, worked out from rx_i and its tick samples: a falling edge
    loads it while edge_lock is clear, and sets the lock; the lock clears in
    a cycle with the line high and high_ticks 3, or on a tick with
    high_ticks 2 and high_early (the run began before its first tick
    sample). Its other clear, a frame completion that sets the filter, does
    not come in the cases that use this: the last data bit of each frame
    behind which a start bit follows is high, and the filter passes it and
    the stop bit."""
    ticks = set(tick_stamps)
    edge, lock, high_ticks, high_early = None, 0, 3, 1
    values = set()
    for cycle in range(last + 1):
        level, prev, tick = line[cycle], line[cycle - 1] if cycle else 1, cycle in ticks
        if level == 0 and prev == 1 and not lock:
            edge, lock = cycle, 1
        elif level == 1 and (high_ticks == 3 or (tick and high_ticks == 2 and high_early)):
            lock = 0
        if level == 0:
            high_ticks = 0
        elif tick:
            if high_ticks == 0:
                high_early = prev
            high_ticks = min(high_ticks + 1, 3)
        if cycle >= first:
            values.add(edge)
    return values


def check_lock(name, case, line, tick_stamps, bit_clocks):
    """The case's high runs around its stop pulse on rx_i: the one before it
    holds three tick samples and a clock beyond them, before the first or
    after the third, and clears the edge lock (spec 4.4); the ones after it
    hold the tick samples listed and no such clock, and do not. Each
    record's timestamp is the edge register's value (edge_register) from
    its byte's start edge through data bit 0, high in every byte of these
    cases, in which the start is placed (a long start to DATA in its first
    samples)."""
    def high_run(first, last):
        assert all(line[c] for c in range(first, last + 1)) and not line[first - 1] \
            and not line[last + 1], f"{name}: rx_i is not high exactly in {first}..{last}"
        return [stamp for stamp in tick_stamps if first <= stamp <= last]

    def releases(first, last, on):
        return len(on) >= 3 and (on[0] > first or on[2] < last)
    first, last = case["lock"]["clear"]
    on = high_run(first, last)
    assert releases(first, last, on), \
        f"{name}: the high run {first}..{last} on tick samples {on} leaves the edge lock set"
    for (first, last), want in case["lock"]["held"]:
        on = high_run(first, last)
        assert on == want and not releases(first, last, on), \
            f"{name}: the high run {first}..{last} on tick samples {on} clears the edge lock"
    for (edge, byte), (record_byte, stamp) in zip(edges_of(case["frames"], bit_clocks),
                                                   case["records"]):
        bit0 = math.ceil(edge + bit_clocks)
        assert byte == record_byte and all(line[c] for c in range(bit0, math.ceil(
            edge + 2 * bit_clocks))), f"{name}: data bit 0 of {byte:#x} is not high"
        bit0_end = next(c for c in range(bit0, len(line)) if line[c] == 0) - 1
        held = edge_register(line, tick_stamps, math.ceil(edge), bit0_end)
        assert held == {stamp}, (
            f"{name}: the edge register holds {sorted(held)} from {byte:#x}'s start edge "
            f"{math.ceil(edge)} through data bit 0 ({bit0_end}), the case's timestamp {stamp}")


async def apply_in_cycles(bench, chans, glb, applies):
    """cfg_apply_i high in each input cycle of ``applies`` [(cycle, channel
    0's pattern byte 0)], cfg_i the settings ``chans`` with that byte; high
    through consecutive such cycles, low in every other."""
    dut = bench.dut
    byte_in = dict(applies)
    while True:
        await FallingEdge(dut.clk_i)
        now = bench.cycle_now()
        if now in byte_in:
            cfgs = [replace(c) for c in chans]
            cfgs[0].pat_byte = [byte_in[now], 0, 0, 0]
            dut.cfg_i.value = pack_cfg(cfgs, glb)
            dut.cfg_apply_i.value = 1
            bench.apply_log.append((now, cfgs, replace(glb)))
        else:
            dut.cfg_apply_i.value = 0
            if now > max(byte_in):
                return


async def run_line_case(dut, name):
    """Channel 0 as in run_case, rx_i as the case lists it, the case's
    applies. Memory: exactly the case's records, each a hit with no flag;
    trig_o one clock per frame, TRIG_DELAY after its first stop sample tick
    as the timing table of spec 4.3 places it for the frame's real start
    edge; the applies, the flip, the adoption cycles and the start cycle
    where the case puts them; memory and trig_o against the models."""
    case = LINE_CASES[name]
    inc = case["inc"]
    tick_clocks = (1 << ACC_W) / inc
    bit_clocks = OVERSAMPLE * tick_clocks
    end = max(edge for edge, _ in case["runs"]) + 1
    line = [1] * end
    level = 1
    runs = dict(case["runs"])
    for cycle in range(end):
        level = runs.get(cycle, level)
        line[cycle] = level
    assert line[-1] == 1, f"{name}: the listed rx_i does not end high"
    # The listed rx_i is a sender's at the nominal rate with the pulses in.
    sent_end = max(math.ceil(edge + (FRAME_BITS + 1) * bit_clocks)
                   for edge, _ in edges_of(case["frames"], bit_clocks))
    sender = sender_line(case["frames"], case["pulses"], bit_clocks, sent_end)
    assert runs_of(sender) == case["runs"], \
        f"{name}: the sender's runs {runs_of(sender)}, the case's {case['runs']}"
    edges = dict(case["edges"])
    assert [byte for byte, _ in case["records"]] == list(edges)
    assert {byte: math.ceil(edge) for edge, byte in edges_of(case["frames"], bit_clocks)} \
        == edges, f"{name}: start edges {edges} are not the sender's"

    run = await drive_line(dut, name, inc, case["runs"], edges, case["applies"])
    bench, glb, arm_cycle, ts_zero = run.bench, run.glb, run.arm_cycle, run.ts_zero
    end_cycle, ticks, first_tick, rx_at = run.end_cycle, run.ticks, run.first_tick, run.rx_at

    # The stimulus is the one meant: rx_i cycle by cycle as recorded, the
    # tick samples of the window (the grid the settings give from the
    # adoption in cycle -3), the tick samples of each bit named and those its
    # pulse covers.
    run.check_recorded(name, line, "case's")
    tick_stamps = run.window_ticks(name, case)   # the rx_i cycle each samples
    for what, (bit_first, bit_last), bit_ticks, (pulse_first, pulse_last), covered in \
            case["bits"]:
        in_bit = [stamp for stamp in tick_stamps if bit_first <= stamp <= bit_last]
        on_pulse = [stamp for stamp in in_bit if pulse_first <= stamp <= pulse_last]
        assert in_bit == bit_ticks and on_pulse == covered, (
            f"{name}: {what} {bit_first}..{bit_last} holds tick samples {in_bit}, the pulse "
            f"{pulse_first}..{pulse_last} covers {on_pulse}")
        # Under two ticks: at most ceil(2P) clock samples, less than 2P clocks.
        assert pulse_last - pulse_first < 2 * tick_clocks
        dut._log.info("%s: %.3f clocks a tick; %s %d..%d holds tick samples %s, the pulse "
                      "%d..%d (%d clock samples) covers %s", name, tick_clocks, what, bit_first,
                      bit_last, in_bit, pulse_first, pulse_last, pulse_last - pulse_first + 1,
                      on_pulse)
    if "lock" in case:
        check_lock(name, case, line, tick_stamps, bit_clocks)

    # The applies and the cycles they fall on: cfg_apply_i high in the
    # case's cycles; the filter's flip on the third low tick sample of the
    # start bit, at its tick (the clock before the first low tick sample is
    # low, spec 4.2, "Edges"), so the start would come in the next cycle, W;
    # the channel in HUNT there and in every adoption cycle (no frame in
    # progress, no tick: an idle point, spec 2.3), each apply adopted in
    # the cycle after it, the first in W; the start in the first cycle after
    # them, a tick.
    pred = bench.predict(end_cycle)
    applies = [(cycle - ts_zero, cfgs[0].pat_byte[0]) for cycle, cfgs, _ in bench.apply_log]
    assert applies == [(APPLY_TS, 0)] + case["applies"], f"{name}: applies {applies}"
    assert ts_zero + APPLY_TS + 1 in pred.adopt_cycles[0], \
        f"{name}: channel 0 adopts in {pred.adopt_cycles[0]}, not in timestamp -3"
    tick_cycles_ts = set(tick - ts_zero for tick in ticks)
    if case["applies"]:
        (byte,) = edges
        index = first_tick[byte]
        low_ticks = tick_stamps[index:index + 3]
        assert rx_at(tick_stamps[index - 1]) == 1 and all(rx_at(s) == 0 for s in low_ticks) \
            and rx_at(low_ticks[0] - 1) == 0, \
            f"{name}: tick samples {tick_stamps[index - 1:index + 3]} of the start edge"
        flip = low_ticks[2] + 2
        assert flip == case["flip"], f"{name}: the filter flips on the tick of {flip}"
        would_start = flip + 1
        adoptions = [stamp + 1 for stamp, _ in case["applies"]]
        assert adoptions == case["adoptions"] and adoptions[0] == would_start, \
            f"{name}: adoptions in {adoptions}, the start would come in {would_start}"
        assert all(stamp not in tick_cycles_ts for stamp in adoptions), \
            f"{name}: a tick in an adoption cycle {adoptions}"
        assert adoptions == list(range(would_start, would_start + len(adoptions)))
        start = adoptions[-1] + 1
        assert start == case["start"] and start in tick_cycles_ts, \
            f"{name}: the start in {start}, a tick: {start in tick_cycles_ts}"
        model_adopts = [cycle - ts_zero for cycle in pred.adopt_cycles[0]]
        assert all(stamp in model_adopts for stamp in adoptions), \
            f"{name}: the model's adoptions {model_adopts}, the case's {adoptions}"
        dut._log.info("%s: applies in %s; the flip on the tick of %d, the start would come in "
                      "%d; adoptions in %s; the start in %d (a tick)", name,
                      [stamp for stamp, _ in case["applies"]], flip, would_start, adoptions,
                      start)

    # The requirement's values: every field of every record in memory.
    wr_ptr, wrapped = int(dut.wr_ptr_o.value), int(dut.wrap_o.value)
    got = check_records(bench, glb, wr_ptr, wrapped, name, case["records"])
    assert not wrapped and wr_ptr == RING[0] + 8 * len(case["records"]), \
        f"{name}: wr_ptr_o {wr_ptr:#x}, wrap_o {wrapped}"
    assert int(dut.ovf_o.value) == 0 and int(dut.bus_err_o.value) == 0, \
        f"{name}: ovf_o {int(dut.ovf_o.value)}, bus_err_o {int(dut.bus_err_o.value)}"
    bench.check_axi()

    # trig_o: one clock per frame (PULSE), TRIG_DELAY clocks after its first
    # stop sample tick, the timing table's (spec 4.3) for the first tick of
    # its real start edge: a clean start for 0xA5 and for 0x55, whose
    # deferred start is placed as the start in W; B for 0x8D.
    stop_ticks = [ticks[first_tick[byte] + STOP_TICK] for byte in edges]
    trig = bench.levels("trig_o", end_cycle)
    rises = [n for n in range(1, end_cycle + 1) if trig[n] and not trig[n - 1]]
    want_rises = [tick + TRIG_DELAY for tick in stop_ticks]
    assert rises == want_rises and all(not trig[n + 1] for n in rises), (
        f"{name}: trig_o rises at timestamps {[n - ts_zero for n in rises]}, expected one clock "
        f"at {[n - ts_zero for n in want_rises]} ({TRIG_DELAY} after the first stop sample "
        f"ticks {[t - ts_zero for t in stop_ticks]})")
    assert end_cycle > stop_ticks[-1] + 2 * TRIG_DELAY

    # Memory, trig_o and the first stop sample ticks against the models too.
    session = pred.sessions[-1]
    assert session.arm_cycle == arm_cycle, \
        f"{name}: the model's arm in cycle {session.arm_cycle}, arm_i rose in {arm_cycle}"
    bench.check_ring(glb, session.expected, wr_ptr, wrapped, name)
    bench.check_trig(pred, session.arm_cycle)
    frames = pred.frames[0]
    assert [(f.data, f.stop_tick_cycle) for f in frames] == list(zip(edges, stop_ticks)), (
        f"{name}: the model's frames and first stop sample ticks "
        f"{[(hex(f.data), f.stop_tick_cycle - ts_zero) for f in frames]}")
    dut._log.info("%s: records %s; trig_o at timestamps %s", name,
                  [rec_str(rec) for rec in got], [n - ts_zero for n in rises])


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_seven_start_behind_stop_pulse_2p1(dut):
    """2.1 clocks a tick: 0xA5 from 46 with a one-sample low pulse in its stop bit (212), then
    0x8D from 214, a high pulse of 5 clock samples (219..223) on the third to fifth of its
    start bit's seven tick samples, data bit 0 high. Records 0xA5 at 46 and 0x8D at 212 (the
    pulse's edge), each a hit with no flag."""
    await run_line_case(dut, "seven_start_behind_stop_pulse_2p1")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_deferred_by_adoption_2p0(dut):
    """2.0 clocks a tick: 0x55 from 49, a low pulse of 4 clock samples (72..75) in data bit 0;
    an apply in 56 changing pattern byte 0, adopted in 57, where the start would come; the
    start in 58, a tick. Record 0x55 at 49, a hit with no flag."""
    await run_line_case(dut, "start_deferred_by_adoption_2p0")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_start_deferred_twice_3p1(dut):
    """3.1 clocks a tick: 0x55 from 75, a low pulse of 7 clock samples (110..116) in data bit
    0; applies in 85 and 86 changing pattern byte 0, adopted in 86, where the start would
    come, and 87; the start in 88, a tick. Record 0x55 at 75, a hit with no flag."""
    await run_line_case(dut, "start_deferred_twice_3p1")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_seven_start_right_behind_stop_pulse_2p09(dut):
    """2.09 clocks a tick: 0xA5 from 49 with a one-sample low pulse in its stop bit (215), then
    0x8D right behind it from 217, a high pulse of 5 clock samples (222..226) on the third to
    fifth of its start bit's seven tick samples, data bit 0 high. Records 0xA5 at 49 and 0x8D
    at 215 (the pulse's edge), each a hit with no flag; 0x8D placed for its own edge."""
    await run_line_case(dut, "seven_start_right_behind_stop_pulse_2p09")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_seven_start_idle3_behind_stop_pulse_2p6(dut):
    """2.6 clocks a tick: 0xA5 from 41 with a low pulse of 6 clock samples (241..246) in its stop
    bit, three clocks of idle line, then 0x8D from 252, a high pulse of 6 clock samples
    (259..264) on the third to fifth of its start bit's seven tick samples, data bit 0 high.
    Records 0xA5 at 41 and 0x8D at 241 (the pulse's edge), each a hit with no flag; 0x8D
    placed for its own edge."""
    await run_line_case(dut, "seven_start_idle3_behind_stop_pulse_2p6")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def t3_os8_seven_start_idle4_behind_stop_pulse_2p09(dut):
    """2.09 clocks a tick: 0xA5 from 30 with a one-sample low pulse in its stop bit (196), four
    clocks of idle line, then 0x8D from 202, a high pulse of 5 clock samples (208..212) on the
    third to fifth of its start bit's seven tick samples, data bit 0 high. Records 0xA5 at 30
    and 0x8D at 196 (the pulse's edge), each a hit with no flag; 0x8D placed for its own
    edge."""
    await run_line_case(dut, "seven_start_idle4_behind_stop_pulse_2p09")
