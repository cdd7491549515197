"""Arms next to frames at the top level (spec 4.4): a frame completing just
before the arm is not recorded, a start edge sampled on rx_i up to the arm
cycle gives no record, and after a rejected false start the real frame keeps
its own start edge. Lines bit-banged at 1 Mbaud; memory checked against the
models and against the spec's rules directly.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from model import rx_model
from model.ot_types import PAR_NONE, TRIG_LEVEL, GlbCfg, Record
from top_bench import N_CH, OVERSAMPLE, TopBench, TxFormat, channel_cfg

FMT_1 = TxFormat(1_000_000, 8, PAR_NONE, 0)
FMT_2 = TxFormat(1_000_000, 8, PAR_NONE, 1)
BIT = 50                   # clocks per bit at 1 Mbaud
TRIG_BYTE = 0x41
# A line level written in the second half of input cycle m is retimed by the
# harness at the next falling edge, so the edge starting cycle m + 2 samples it
# first. Writing away from the falling edge keeps clear of the retiming flop.
DRIVE_TO_SAMPLE = 2
WATCHDOG_CYCLES = 200_000


def frame_levels(fmt, data):
    return [0] + [(data >> k) & 1 for k in range(fmt.data_bits)] + [1] * (1 + fmt.two_stop)


class Banger:
    """Line changes planned per cycle and driven at falling edges; the plan
    is given in sample cycles (the cycle whose starting edge first samples
    the change, as bench.transitions() records it)."""

    def __init__(self, bench):
        self.bench = bench
        self.plan = {}          # sample cycle -> {channel: level}

    def put(self, channel, sample_cycle, levels_cycles):
        """levels_cycles: [(level, cycles)] from sample_cycle on."""
        cycle = sample_cycle
        for level, length in levels_cycles:
            self.plan.setdefault(cycle, {})[channel] = level
            cycle += length
        return cycle

    def put_frame(self, channel, sample_cycle, fmt, data):
        return self.put(channel, sample_cycle, [(lvl, BIT) for lvl in frame_levels(fmt, data)])

    def planned(self, channel):
        return sorted((c, lv[channel]) for c, lv in self.plan.items() if channel in lv)

    async def run(self, arm_at=None):
        """Drive every planned change; arm_i rises at the falling edge of
        input cycle ``arm_at`` (an arm taking effect in that cycle)."""
        dut = self.bench.dut
        last = max(list(self.plan) + [arm_at or 0])
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(dut.clk_i)
            await Timer(2, unit="ns")
            now = self.bench.cycle_now()
            for channel, level in self.plan.get(now + DRIVE_TO_SAMPLE, {}).items():
                getattr(dut, f"line{channel}_i").value = level
            await FallingEdge(dut.clk_i)
            now = self.bench.cycle_now()
            if arm_at is not None and now == arm_at:
                dut.arm_i.value = 1
                self.bench.arm_log.append((now, 1))
            if now >= last:
                self.plan = {}
                return
        raise AssertionError("watchdog: bit-banged stimulus did not finish")


def plan_done(bench, banger, channel, end_cycle):
    """Completion cycles of the frames the receiver model sees on a channel
    for the line so far plus the plan (no arm: the receiver's path on the
    line does not depend on it)."""
    model = rx_model.RxModel(OVERSAMPLE, 24)
    for cycle, chans, _ in bench.apply_log:
        model.set_cfg(cycle + 1, chans[channel])
    history = bench.transitions()[channel]
    return [f for f in model.run(history + banger.planned(channel), end_cycle)]


async def configure(bench, fmt, channels=range(N_CH), pre_depth=16):
    chans = [channel_cfg(fmt) for _ in range(N_CH)]
    for c in channels:
        chans[c].pat_len, chans[c].pat_byte, chans[c].pat_mask = 1, [TRIG_BYTE, 0, 0, 0], \
            [0xFF, 0, 0, 0]
    glb = GlbCfg(ring_base=0x4000, ring_size=0x1000, pre_depth=pre_depth, trig_mode=TRIG_LEVEL,
                 flush_timeout=0)
    await bench.apply(chans, glb)
    await ClockCycles(bench.dut.clk_i, 40)
    return glb


async def finish_session(bench, glb, channels, what):
    """Trigger frame and a filler on the given channels, disarm, drain; memory
    equals the model's prediction; returns the session's records and arm cycle."""
    banger = Banger(bench)
    start = bench.cycle_now() + 20 * BIT
    for c in channels:
        banger.put_frame(c, start, bench.fmt[c], TRIG_BYTE)
        banger.put_frame(c, start + 14 * BIT, bench.fmt[c], 0x12)
    await banger.run()
    await ClockCycles(bench.dut.clk_i, 20 * BIT)
    await bench.disarm_and_drain()
    pred = bench.predict()
    session = pred.sessions[-1]
    records = [Record.unpack(r) for r in bench.check_session(session, glb)]
    bench.check_trig(pred, first=session.arm_cycle)
    bench.check_axi()
    for c in channels:
        mine = [r for r in records if r.channel == c]
        stamps = [r.ts for r in mine]
        assert stamps == sorted(stamps), f"{what}: ch{c} records out of timestamp order {stamps}"
        assert [r.trigger for r in mine].count(1) == 1, f"{what}: ch{c} trigger records {mine}"
    return records, session.arm_cycle, pred


async def r1_session(bench, fmt, channels, lead, data):
    """A frame completes on every listed channel in the same cycle d; the arm
    takes effect in d + lead. Spec 4.4: none of them is recorded."""
    what = f"R1 {len(channels)} channel(s), {1 + fmt.two_stop} stop, arm {lead} after done"
    for c in range(N_CH):
        bench.fmt[c] = fmt
    glb = await configure(bench, fmt)
    banger = Banger(bench)
    start = bench.cycle_now() + 10 * BIT
    for c in channels:
        banger.put_frame(c, start, fmt, data)
    end = start + 20 * BIT
    done = {plan_done(bench, banger, c, end)[-1].done_cycle for c in channels}
    assert len(done) == 1, f"{what}: completions {done}"
    arm_at = done.pop() + lead
    await banger.run(arm_at=arm_at)
    records, arm, pred = await finish_session(bench, glb, channels, what)
    assert arm == arm_at, f"{what}: arm took effect in {arm}, planned {arm_at}"
    # Only the session's own frames: per channel its trigger frame, then 0x12.
    for c in channels:
        mine = [(r.data, r.trigger) for r in records if r.channel == c]
        assert mine == [(TRIG_BYTE, 1), (0x12, 0)], f"{what}: ch{c} records {mine}"
    bench.log.info("%s: not recorded (%d discarded from the frame register, %d pushes "
                   "not stored)", what, len([d for d in pred.discarded if d[0] >= arm]),
                   len([u for u in pred.unstored if u[0] >= arm]))


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def r1_frame_done_before_arm(dut):
    """A frame that completed one, two or three cycles before the arm takes
    effect (one channel; one and two stop bits, a matching byte so that it
    carries the trigger flag) is not recorded; the records after the arm
    start with the session's own frames and carry one trigger."""
    bench = TopBench(dut, "top-arm-window-r1")
    await bench.start()
    for fmt in (FMT_1, FMT_2):
        for lead in (1, 2, 3):
            await r1_session(bench, fmt, [0], lead, TRIG_BYTE)
    bench.cover("cp_arm_across_frame")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def r2_start_edge_at_the_arm(dut):
    """A start edge first sampled low on rx_i two cycles before the arm, one
    before, in the arm cycle, one after and three after. Records count from
    the arm (ts 0 in the cycle after it), and a frame is kept only when its
    record timestamp is >= 0: the first three are dropped, the last two are
    kept with timestamps 0 and 2 (spec 4.4)."""
    bench = TopBench(dut, "top-arm-window-r2")
    await bench.start()
    bench.fmt[0] = FMT_1
    for lead in (-2, -1, 0, 1, 3):
        what = f"R2 rx_i sampled low {lead} cycles from the arm"
        glb = await configure(bench, FMT_1, channels=[0])
        banger = Banger(bench)
        arm_at = bench.cycle_now() + 10 * BIT
        # Sampled low at the end of cycle arm + lead: the sample cycle is the next.
        banger.put_frame(0, arm_at + lead + 1, FMT_1, 0x33)
        await banger.run(arm_at=arm_at)
        records, arm, _ = await finish_session(bench, glb, [0], what)
        assert arm == arm_at, f"{what}: arm took effect in {arm}, planned {arm_at}"
        kept = [r for r in records if r.data == 0x33]
        record_ts = lead - 1
        if record_ts >= 0:
            assert [r.ts for r in kept] == [record_ts], f"{what}: records {kept}"
        else:
            assert not kept, f"{what}: a frame sampled before the new time base kept: {kept}"
        assert min(r.ts for r in records) >= 0 and max(r.ts for r in records) < 1 << 30
    bench.cover("cp_arm_across_frame")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def r3_false_start_then_real_frame(dut):
    """A low pulse of 12 clocks (about 3.8 ticks: the filter passes it) that
    is high again at the re-qualification sample, then the real frame 18
    clocks later, its start edge falling while the receiver is in START of
    the false start. The record's timestamp is the real start edge; also
    with the arm between the pulse and the real edge, where the frame is
    kept (the pulse's edge is stale, the real one is not)."""
    bench = TopBench(dut, "top-arm-window-r3")
    await bench.start()
    bench.fmt[0] = FMT_1
    for arm_between in (False, True):
        what = f"R3 false start then frame, arm between {arm_between}"
        glb = await configure(bench, FMT_1, channels=[0])
        banger = Banger(bench)
        pulse = bench.cycle_now() + 10 * BIT
        real = banger.put(0, pulse, [(0, 12), (1, 18)])
        banger.put_frame(0, real, FMT_1, 0x5A)
        arm_at = pulse + 4 if arm_between else pulse - 5 * BIT
        await banger.run(arm_at=arm_at)
        records, arm, pred = await finish_session(bench, glb, [0], what)
        assert arm == arm_at, f"{what}: arm took effect in {arm}, planned {arm_at}"
        # The case is the one meant: the model saw a false start after the real edge.
        frame = next(f for f in pred.frames[0] if f.data == 0x5A and f.start_cycle > pulse)
        assert frame.start_cycle > real, f"{what}: model frame {frame}"
        kept = [r for r in records if r.data == 0x5A]
        # rx_i first sampled low at the end of cycle real - 1; ts 0 in arm + 1.
        want_ts = (real - 1) - (arm + 1)
        assert [r.ts for r in kept] == [want_ts], (
            f"{what}: record ts {[r.ts for r in kept]}, real start edge gives {want_ts} "
            f"(the pulse would give {(pulse - 1) - (arm + 1)})")
    bench.cover("cp_rx_false_start_edge")


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def r1_four_channels_done_before_arm(dut):
    """Frames complete on all four channels in the same cycle; the arm takes
    effect four cycles later (the packer has granted all of them, the last
    in the arm cycle) and then one cycle later (three still wait in their
    frame registers), two and three cycles later, with one and two stop
    bits: none is recorded (spec 4.4)."""
    bench = TopBench(dut, "top-arm-window-r1-four")
    await bench.start()
    for lead in (4, 1, 2, 3):
        for fmt in (FMT_1, FMT_2):
            await r1_session(bench, fmt, list(range(N_CH)), lead, TRIG_BYTE)
    bench.cover("cp_arm_across_frame")
