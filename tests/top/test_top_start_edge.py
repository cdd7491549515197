"""Start-edge timestamp at the top level (spec 4.4): a one-clock high sample
of rx_i in a start bit, before the filter has passed the start, leaves the
record's timestamp at the frame's first low sample; a frame that began
before an arm stays dropped when such a sample follows the arm's ts_clear
window. One channel, 8N1, 8 to 16 clocks per tick, a pattern that every byte
matches; lines bit-banged per cycle, the high samples through the bench's
glitch injector; memory and trig_o against the models and against the
spec's timestamp rule directly.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [{"name": "default"},
                 {"name": "os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}}],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from model.ot_types import PAR_NONE, TRIG_LEVEL, ChCfg, GlbCfg, Record
from top_bench import ACC_W, N_CH, OVERSAMPLE, TopBench

# A level written just after the rising edge that starts input cycle m is
# retimed by the harness at the next falling edge, so the edge starting
# cycle m + 2 samples it first (its sample cycle, as bench.transitions()
# records it).
DRIVE_TO_SAMPLE = 2
WATCHDOG_CYCLES = 400_000
FRAME_BITS = 10             # 8N1
RING_BASE = 0x0008_0000
RING_WORDS = 64


class CycleDriver:
    """rx lines and their glitch injectors planned per sample cycle, arm_i per
    input cycle (the cycle in which the controller sees it)."""

    def __init__(self, bench):
        self.bench = bench
        self.plan = {}          # sample cycle -> {signal name: level}
        self.arm = {}           # input cycle -> arm_i

    def put(self, name, sample_cycle, level):
        self.plan.setdefault(sample_cycle, {})[name] = level

    def frame(self, channel, sample_cycle, data, bit_clocks, data_bits=8):
        """An 8N1-style frame whose start bit is first sampled in
        ``sample_cycle``; bit k begins round(k * bit_clocks) later. Returns
        the sample cycle in which the stop bit ends."""
        levels = [0] + [(data >> k) & 1 for k in range(data_bits)] + [1]
        for index, level in enumerate(levels):
            self.put(f"line{channel}_i", sample_cycle + round(index * bit_clocks), level)
        return sample_cycle + round(len(levels) * bit_clocks)

    def pulse(self, channel, sample_cycle, samples):
        """rx_i inverted for ``samples`` clock samples from ``sample_cycle`` on
        (the bench's glitch injector)."""
        self.put(f"glitch{channel}_i", sample_cycle, 1)
        self.put(f"glitch{channel}_i", sample_cycle + samples, 0)

    def set_arm(self, input_cycle, value):
        self.arm[input_cycle] = value

    async def run(self):
        bench, dut = self.bench, self.bench.dut
        last = max(list(self.plan) + [c + DRIVE_TO_SAMPLE for c in self.arm])
        first = min(self.plan, default=last)
        assert first > bench.cycle_now() + DRIVE_TO_SAMPLE + 1, "plan starts in the past"
        for _ in range(WATCHDOG_CYCLES):
            await RisingEdge(dut.clk_i)
            await Timer(2, unit="ns")
            now = bench.cycle_now()
            for name, level in self.plan.get(now + DRIVE_TO_SAMPLE, {}).items():
                getattr(dut, name).value = level
            await FallingEdge(dut.clk_i)
            now = bench.cycle_now()
            if now in self.arm:
                dut.arm_i.value = self.arm[now]
                bench.arm_log.append((now, self.arm[now]))
            if now >= last:
                return
        raise AssertionError("watchdog: the planned stimulus did not finish")


async def on_whole_ns():
    """Wait for a whole-nanosecond time. The bench numbers cycles from
    differences of float nanosecond times; a test that follows another in
    the same simulation starts one step after a whole nanosecond, and from a
    release time there a difference can round down by one cycle."""
    rest = round(get_sim_time("ps")) % 1000
    if rest:
        await Timer(1000 - rest, unit="ps")


def every_byte_cfg(period):
    """Channel 0: 8N1, ``period`` clocks per tick (the increment 2^ACC_W /
    period), a one-byte pattern with mask 0 (every frame a hit)."""
    return ChCfg(enable=1, baud_inc=round((1 << ACC_W) / period), data_bits=8, parity=PAR_NONE,
                 two_stop=0, pat_len=1, pat_byte=[0, 0, 0, 0], pat_mask=[0, 0, 0, 0])


async def configure(bench, period, pre_depth=8):
    chans = [every_byte_cfg(period)] + [ChCfg() for _ in range(N_CH - 1)]
    glb = GlbCfg(ring_base=RING_BASE, ring_size=8 * RING_WORDS, pre_depth=pre_depth,
                 trig_mode=TRIG_LEVEL, flush_timeout=0)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(bench.dut.clk_i, 40)
    return glb


async def finish(bench, glb, bit_clocks, what):
    """Idle, disarm, drain, predict. Returns (the records in memory, the
    session, the prediction)."""
    await ClockCycles(bench.dut.clk_i, int(3 * bit_clocks))
    await bench.disarm_and_drain(WATCHDOG_CYCLES)
    pred = bench.predict()
    session = pred.sessions[-1]
    records = [Record.unpack(r) for r in bench.memory_records(
        glb.ring_base, glb.ring_size, int(bench.dut.wr_ptr_o.value),
        int(bench.dut.wrap_o.value))]
    assert all(r.channel == 0 for r in records), f"{what}: records of a disabled channel"
    return records, session, pred


def check_models(bench, pred, session, glb):
    """Memory and trig_o against the models, after the spec's own values."""
    bench.check_session(session, glb)
    bench.check_trig(pred, first=session.arm_cycle)
    bench.check_axi()


def model_frame(pred, data, after):
    """The model's channel-0 frame (completed or dropped) with that byte
    starting after ``after``."""
    frames = [f for f in pred.frames[0] + pred.dropped[0] if f.data == data and
              f.start_cycle > after]
    assert frames, f"the model follows no frame {data:#x} after cycle {after}"
    return min(frames, key=lambda f: f.start_cycle)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def pulse_in_start_bit_keeps_timestamp(dut):
    """Armed, every byte a hit: each frame's rx_i is first sampled low at the
    end of cycle s and high again for one clock sample at the end of cycle
    s + k, k from 3 to 2P (P the clocks per tick: 8, 11, 16), before the
    filter passes the start. Every record's timestamp is that of cycle s
    (spec 4.4: ts in the cycle at whose end rx_i was first sampled low,
    counted from 0 in the cycle after the arm), never the pulse's edge.
    Cover: cp_rx_start_edge_held."""
    bench = TopBench(dut, "top-start-edge-pulse")
    await on_whole_ns()
    await bench.start()
    rng = bench.rng
    cases = 0
    for period in (8, 11, 16):
        what = f"{period} clocks per tick"
        glb = await configure(bench, period)
        bit_clocks = OVERSAMPLE * (1 << ACC_W) / every_byte_cfg(period).baud_inc
        await bench.set_arm(1)
        arm_request = bench.arm_log[-1][0]
        driver = CycleDriver(bench)
        start = bench.cycle_now() + round(4 * bit_clocks)
        plan = []
        for k in sorted({3, 4, period - 1, period, period + 3, 2 * period - 1, 2 * period}):
            data = rng.randrange(256)
            s = start - 1           # sampled low at the end of cycle s
            driver.frame(0, start, data, bit_clocks)
            # rx_i high at the end of cycle s + k only: sample cycle s + k + 1.
            driver.pulse(0, s + k + 1, 1)
            plan.append((s, k, data))
            start += round((FRAME_BITS + 2) * bit_clocks)
        await driver.run()
        records, session, pred = await finish(bench, glb, bit_clocks, what)
        arm = session.arm_cycle
        assert arm == arm_request, f"{what}: arm took effect in {arm}, arm_i rose in {arm_request}"
        # The case is the one meant: the pulse's falling edge (on the
        # synchronized line in cycle s + k + 3) is latched before the
        # receiver's start copies the edge register.
        for s, k, data in plan:
            frame = model_frame(pred, data, s)
            assert s + k + 4 <= frame.start_cycle, (
                f"{what}: k {k}: the pulse's edge in cycle {s + k + 4} is not before the "
                f"start in cycle {frame.start_cycle}")
        want = [(s - (arm + 1), data) for s, _, data in plan]
        got = [(r.ts, r.data) for r in records]
        assert got == want, (
            f"{what}: records (ts, data) {got}, the spec's {want} (the pulses' edges would "
            f"give {[(s + k + 1 - (arm + 1), d) for s, k, d in plan]})")
        check_models(bench, pred, session, glb)
        cases += len(plan)
        dut._log.info("%s: %d frames with a one-sample high pulse in the start bit keep the "
                      "timestamp of their first low sample", what, len(plan))
    bench.cover("cp_rx_start_edge_held")
    dut._log.info("%d frames checked", cases)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def frame_before_arm_stays_dropped(dut):
    """Not armed: a frame's rx_i is first sampled low at the end of cycle s,
    arm_i rises in cycle s + 2, s + 3 or s + 4 (the arm takes effect there),
    and rx_i is high for one clock sample in the start bit 4 or more cycles
    after the arm, after the ts_clear window. The frame began before the arm:
    no record and no trigger from it (spec 4.4, frames across an arm); the
    frame after it is the capture's trigger record and its only record, its
    timestamp counted from the arm. Eight frames, 12 clocks per tick.
    Cover: cp_arm_across_frame."""
    bench = TopBench(dut, "top-start-edge-arm")
    await on_whole_ns()
    await bench.start()
    period = 12
    bit_clocks = OVERSAMPLE * (1 << ACC_W) / every_byte_cfg(period).baud_inc
    # (arm lead j: arm in s + j; pulse delay d: rx_i high at the end of cycle arm + d)
    cases = [(2, 4), (3, 4), (4, 4), (2, period), (3, period + 1), (4, 2 * period - 6),
             (2, 2 * period - 3), (3, 3 * period)]
    glb = await configure(bench, period)
    before_start = 0
    for j, d in cases:
        what = f"arm at s + {j}, pulse {d} cycles after the arm"
        driver = CycleDriver(bench)
        start = bench.cycle_now() + round(4 * bit_clocks)
        s = start - 1
        arm_at = s + j
        pulse = arm_at + d + 1          # sample cycle of the high sample
        assert pulse < start + bit_clocks - 1, f"{what}: the pulse is not in the start bit"
        driver.frame(0, start, 0x3C, bit_clocks)
        driver.pulse(0, pulse, 1)
        driver.set_arm(arm_at, 1)
        second = start + round((FRAME_BITS + 4) * bit_clocks)
        driver.frame(0, second, 0x66, bit_clocks)
        await driver.run()
        records, session, pred = await finish(bench, glb, bit_clocks, what)
        arm = session.arm_cycle
        assert arm == arm_at, f"{what}: arm took effect in {arm}, planned {arm_at}"
        dropped = model_frame(pred, 0x3C, s)
        assert dropped in pred.dropped[0], f"{what}: the model keeps the frame across the arm"
        before_start += pulse + 3 <= dropped.start_cycle
        got = [(r.ts, r.data, r.trigger) for r in records]
        want = [((second - 1) - (arm + 1), 0x66, 1)]
        assert got == want, f"{what}: records (ts, data, trigger) {got}, the spec's {want}"
        check_models(bench, pred, session, glb)
    dut._log.info("%d frames across an arm with a high sample after the window dropped "
                  "(%d of them with the sample's edge before the receiver's start)", len(cases),
                  before_start)
    assert before_start, "no pulse came before a start: the case is not the one meant"
    bench.cover("cp_arm_across_frame")
