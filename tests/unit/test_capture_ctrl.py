"""Unit test of ot_capture_ctrl against CtrlModel (spec 5.2, 5.3, 7.2, 8, 12):
arm request, capture states, time base and its ts_clear window, store,
trigger gating and trig_o modes, flush (also without a ring), halt and the
arm request it drops, busy_o, latched configuration, the trigger record
dropped for a full buffer (trig_lost_o), reset in operation, random."""
BUILD = {
    "toplevel": "ot_capture_ctrl",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_capture_ctrl.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "n1", "parameters": {"N_CH": 1}},
        {"name": "n8", "parameters": {"N_CH": 8}},
    ],
    "timeout_s": 900,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.capture_model import CtrlModel
from model.ot_types import (CAP_FLUSH, CAP_HALTED, CAP_IDLE, CAP_PRETRIG,
                            CAP_TRIGGERED, TRIG_LEVEL, TRIG_PULSE, GlbCfg)

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
N_CH = PARAMS.get("N_CH", 4)
INPUTS = ("arm", "hit", "glb_cfg", "wr_idle", "ring_empty", "bus_err", "inflight",
          "push_capt", "stored", "stored_trig", "dropped_trig")
OUTPUTS = ("ts", "trig", "state", "arm_start", "ts_clear", "glb_cfg", "store", "pretrig",
           "drain", "flush", "busy", "capture", "fire", "flush_capt", "done", "ring_base",
           "trig_lost")
# ts_clear_o: the arm cycle and TsSyncLatency = 2 cycles after it (spec 4.4).
TS_CLEAR_CYCLES = 3
STATE_NAMES = {CAP_IDLE: "IDLE", CAP_PRETRIG: "PRETRIG", CAP_TRIGGERED: "TRIGGERED",
               CAP_FLUSH: "FLUSH", CAP_HALTED: "HALTED"}


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def random_glb(rng, trig_mode=None, ring_size=None):
    """A random global configuration; unless ring_size is given, one with a ring
    of at least one record, so that FLUSH waits for the buffer to empty."""
    glb = GlbCfg(ring_base=rng.getrandbits(32) & ~7,
                 ring_size=max(8, rng.getrandbits(32) & ~7),
                 pre_depth=rng.getrandbits(6),
                 trig_mode=rng.getrandbits(1) if trig_mode is None else trig_mode,
                 flush_timeout=rng.getrandbits(16))
    if ring_size is not None:
        glb.ring_size = ring_size
    return glb


class Bench:
    """Holds the input levels, drives them at the falling edge, compares with CtrlModel."""

    def __init__(self, dut):
        self.dut = dut
        self.model = CtrlModel(N_CH)
        self.cycle = 0
        self.levels = {"arm": 0, "hit": 0, "glb_cfg": GlbCfg().pack(), "wr_idle": 1,
                       "ring_empty": 1, "bus_err": 0, "inflight": 0, "push_capt": 0,
                       "stored": 0, "stored_trig": 0, "dropped_trig": 0}
        self.last = None

    def drive(self):
        for name in INPUTS:
            getattr(self.dut, name + "_i").value = self.levels[name]

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive()
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def tick(self, **changes):
        """One cycle with the given inputs changed (hit lasts this cycle only)."""
        dut = self.dut
        if self.last and self.last["arm_start"]:
            # The writer clears its sticky bus error at the end of the arm_start cycle.
            self.levels["bus_err"] = 0
        self.levels.update(changes)
        if isinstance(self.levels["glb_cfg"], GlbCfg):
            self.levels["glb_cfg"] = self.levels["glb_cfg"].pack()
        self.drive()
        await ReadOnly()
        expected = self.model.step(self.levels)
        where = (f"cycle {self.cycle} (model state {STATE_NAMES[expected['state']]}, "
                 f"inputs {self.levels})")
        actual = {name: read_int(getattr(dut, name + "_o")) for name in OUTPUTS}
        for name in OUTPUTS:
            assert actual[name] == expected[name], \
                f"{where}: {name}_o {actual[name]:#x}, expected {expected[name]:#x}"
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        # hit and the buffer's stored and dropped flags are one-cycle inputs
        self.levels.update(hit=0, stored=0, stored_trig=0, dropped_trig=0)
        self.last = expected
        return expected

    async def until(self, condition, limit, what):
        """Cycles with unchanged inputs until the model's outputs meet condition."""
        for _ in range(limit):
            out = await self.tick()
            if condition(out):
                return out
        raise AssertionError(f"cycle {self.cycle}: watchdog, {what} not within {limit} cycles")

    async def reset_in_operation(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.levels.update(arm=0, hit=0, wr_idle=1, ring_empty=1, bus_err=0, inflight=0,
                           push_capt=0, stored=0, stored_trig=0, dropped_trig=0)
        self.drive()
        await Timer(2, unit="ns")
        assert read_int(dut.state_o) == CAP_IDLE and read_int(dut.trig_o) == 0
        assert read_int(dut.done_o) == 0 and read_int(dut.fire_o) == 0
        assert read_int(dut.capture_o) == 0 and read_int(dut.flush_capt_o) == 0
        assert read_int(dut.ring_base_o) == 0 and read_int(dut.trig_lost_o) == 0
        assert read_int(dut.ts_o) == 0 and read_int(dut.busy_o) == 0
        assert read_int(dut.ts_clear_o) == 0 and read_int(dut.store_o) == 0
        assert read_int(dut.glb_cfg_o) == GlbCfg().pack()
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        self.model.reset()
        dut.rst_ni.value = 1

    async def arm(self, glb=None, wait=True):
        """Rising edge of arm_i; returns once it took effect (state PRETRIG)."""
        if glb is not None:
            self.levels["glb_cfg"] = glb.pack()
        if self.levels["arm"]:
            await self.tick(arm=0)
        out = await self.tick(arm=1)
        if wait and not out["arm_start"]:
            await self.until(lambda o: o["arm_start"], 50, "arm_start_o")
        return await self.tick()


def one_hit(rng):
    return 1 << rng.randrange(N_CH)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def arm_request(dut):
    """Edge detection, held arm, waiting for the writer, arm during FLUSH, re-arm from HALTED.
    Cover points: none."""
    rng = random.Random("capture-ctrl-arm-request")
    bench = Bench(dut)
    await bench.start()
    for _ in range(5):
        await bench.tick()
    # A rising edge in IDLE with the writer idle takes effect in that cycle.
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1 and out["state"] == CAP_IDLE
    out = await bench.tick()
    assert out["state"] == CAP_PRETRIG and out["ts"] == 0 and out["arm_start"] == 0
    # Held high: no second request, whatever the state does.
    for _ in range(20):
        out = await bench.tick()
        assert out["arm_start"] == 0 and out["state"] == CAP_PRETRIG
    await bench.tick(arm=0)
    assert bench.model.state == CAP_IDLE
    # Writer busy: the request waits while arm_i stays high ...
    await bench.tick(wr_idle=0, arm=1)
    for _ in range(7):
        out = await bench.tick()
        assert out["arm_start"] == 0 and out["busy"] == 1
    out = await bench.tick(wr_idle=1)
    assert out["arm_start"] == 1
    await bench.tick(arm=0)
    # ... and is forgotten when arm_i falls before the writer is idle.
    await bench.tick(wr_idle=0, arm=1)
    await bench.tick()
    await bench.tick(arm=0)
    out = await bench.tick(wr_idle=1)
    assert out["arm_start"] == 0
    for _ in range(3):
        await bench.tick()
    assert bench.model.state == CAP_IDLE
    # Arm during FLUSH waits for the flush to end, then takes effect.
    await bench.arm(random_glb(rng, TRIG_LEVEL))
    await bench.tick(hit=one_hit(rng))
    assert bench.model.state == CAP_TRIGGERED
    await bench.tick(arm=0, ring_empty=0)
    assert bench.model.state == CAP_FLUSH
    await bench.tick(arm=1)
    for _ in range(10):
        out = await bench.tick()
        assert out["arm_start"] == 0 and out["state"] == CAP_FLUSH
    await bench.tick(ring_empty=1)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["arm_start"] == 1, "arm held through FLUSH lost"
    await bench.tick()
    assert bench.model.state == CAP_PRETRIG
    # From HALTED, arm_i still high is not a request: a new edge is needed.
    await bench.tick(hit=one_hit(rng))
    await bench.tick(bus_err=1, wr_idle=0)
    out = await bench.tick()
    assert out["state"] == CAP_HALTED
    for _ in range(5):
        out = await bench.tick(wr_idle=1)
        assert out["arm_start"] == 0 and out["state"] == CAP_HALTED
    await bench.tick(arm=0)
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1 and out["state"] == CAP_HALTED
    out = await bench.tick(bus_err=0)
    assert out["state"] == CAP_PRETRIG


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def time_base(dut):
    """ts_o counts from reset, clears at the end of the arm_start_o cycle, keeps counting.
    Cover points: none."""
    bench = Bench(dut)
    await bench.start()
    for cycle in range(40):
        out = await bench.tick()
        assert out["ts"] == cycle
    out = await bench.tick(arm=1)
    assert out["ts"] == 40 and out["arm_start"] == 1
    for cycle in range(30):
        out = await bench.tick()
        assert out["ts"] == cycle
    # Counting goes on in every state: IDLE again, then a new arm clears it.
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    before = bench.last["ts"]
    out = await bench.tick(arm=1)
    assert out["ts"] == before + 1
    out = await bench.tick()
    assert out["ts"] == 0


async def expect_window(bench, first, what):
    """``first``: outputs of an arm_start_o cycle. ts_clear_o is high in it and
    the two cycles after it, then low; store_o is low through the window and
    high after it while the capture stays in PRETRIG."""
    assert first["arm_start"] == 1 and first["ts_clear"] == 1 and first["store"] == 0, what
    for k in range(1, TS_CLEAR_CYCLES + 2):
        out = await bench.tick()
        inside = k < TS_CLEAR_CYCLES
        assert out["ts_clear"] == int(inside), f"{what}: ts_clear_o {out['ts_clear']} {k} after"
        assert out["state"] == CAP_PRETRIG and out["store"] == int(not inside), \
            f"{what}: store_o {out['store']} {k} cycles after the arm"
        assert out["ts"] == k - 1
    return out


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def ts_clear_window(dut):
    """ts_clear_o (spec 4.4, 12): high in the arm_start_o cycle and the two after
    it, from IDLE and from HALTED; store_o low in that window although the state
    is PRETRIG; a trigger event in the window still counts (the state machine
    is not gated); a second arm taking effect inside the window of the first
    (disarm and re-arm at once) restarts it; a reset inside the window ends it.
    Never high otherwise (also checked every cycle against CtrlModel)."""
    rng = random.Random("capture-ctrl-ts-clear-window")
    bench = Bench(dut)
    await bench.start()
    for _ in range(5):
        out = await bench.tick()
        assert out["ts_clear"] == 0
    out = await bench.tick(arm=1, glb_cfg=random_glb(rng))
    await expect_window(bench, out, "arm from IDLE")
    # Disarm in PRETRIG, then a new edge the cycle IDLE returns: windows overlap.
    await bench.tick(arm=0)
    out = await bench.tick(arm=0)
    assert out["state"] == CAP_IDLE
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1
    out1 = await bench.tick(arm=0)
    assert out1["ts_clear"] == 1 and out1["store"] == 0 and out1["state"] == CAP_PRETRIG
    out2 = await bench.tick(arm=1)
    assert out2["state"] == CAP_IDLE and out2["ts_clear"] == 1 and out2["arm_start"] == 1, \
        "re-arm inside the window did not take effect"
    await expect_window(bench, out2, "re-arm inside the window")
    # A hit in the window triggers; store_o still waits for the window's end.
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1
    out = await bench.tick(hit=one_hit(rng))
    assert out["ts_clear"] == 1 and out["store"] == 0 and out["state"] == CAP_PRETRIG
    out = await bench.tick()
    assert out["state"] == CAP_TRIGGERED and out["ts_clear"] == 1 and out["store"] == 0
    out = await bench.tick()
    assert out["state"] == CAP_TRIGGERED and out["ts_clear"] == 0 and out["store"] == 1
    # From HALTED.
    await bench.tick(bus_err=1)
    out = await bench.tick(arm=0)
    assert out["state"] == CAP_HALTED and out["store"] == 0
    out = await bench.tick(arm=1)
    await expect_window(bench, out, "arm from HALTED")
    # A reset in the window: ts_clear_o low at once and after the release.
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1
    await bench.reset_in_operation()
    for _ in range(4):
        out = await bench.tick(arm=0)
        assert out["ts_clear"] == 0
    dut._log.info("cover: ts_clear window from IDLE, HALTED, overlapping and cut by reset")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def trigger_modes_and_gating(dut):
    """trig_o one cycle after a hit in LEVEL and PULSE; no event outside PRETRIG and
    TRIGGERED or with arm_i low; cover: cp_trig_latency (controller part)."""
    rng = random.Random("capture-ctrl-trigger")
    bench = Bench(dut)
    await bench.start()
    # No event in IDLE.
    for _ in range(5):
        out = await bench.tick(hit=one_hit(rng))
        assert out["trig"] == 0
    await bench.tick()
    assert bench.model.state == CAP_IDLE and bench.last["trig"] == 0
    # LEVEL: rises one cycle after the first hit, holds until arm_i falls.
    await bench.arm(random_glb(rng, TRIG_LEVEL))
    for _ in range(3):
        await bench.tick()
    out = await bench.tick(hit=one_hit(rng))
    assert out["trig"] == 0
    out = await bench.tick()
    assert out["trig"] == 1 and out["state"] == CAP_TRIGGERED
    dut._log.info("cover: cp_trig_latency (LEVEL, one cycle after hit)")
    for _ in range(10):
        out = await bench.tick(hit=one_hit(rng) if rng.random() < 0.3 else 0)
        assert out["trig"] == 1
    out = await bench.tick(arm=0, ring_empty=0, hit=one_hit(rng))
    assert out["trig"] == 1
    out = await bench.tick()
    assert out["trig"] == 0 and out["state"] == CAP_FLUSH
    # No event in FLUSH, even with arm_i high again.
    await bench.tick(arm=1, ring_empty=0)
    for _ in range(4):
        out = await bench.tick(hit=one_hit(rng))
        assert out["trig"] == 0
    await bench.tick(ring_empty=1)
    await bench.until(lambda o: o["state"] == CAP_PRETRIG, 5, "re-arm after flush")
    # The request pending through FLUSH armed with the configuration seen in arm_start.
    await bench.tick(arm=0)
    assert bench.model.state == CAP_IDLE
    # PULSE: one cycle per event; hits on consecutive cycles give a steady high.
    await bench.arm(random_glb(rng, TRIG_PULSE))
    hits = [1, 0, 0, 1, 1, 1, 0, 1, 0, 0, 0, 1, 0]
    trace = []
    for hit in hits + [0, 0]:
        out = await bench.tick(hit=one_hit(rng) if hit else 0)
        trace.append(out["trig"])
    assert trace == [0] + hits + [0], f"PULSE trig_o {trace} for hits {hits}"
    dut._log.info("cover: cp_trig_latency (PULSE, one cycle per event)")
    # Hit in the cycle arm_i falls in TRIGGERED: no event.
    out = await bench.tick(arm=0, hit=one_hit(rng))
    out = await bench.tick()
    assert out["trig"] == 0
    # Hit in the cycle arm_i falls in PRETRIG: no event, back to IDLE.
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    await bench.arm(random_glb(rng, TRIG_LEVEL))
    out = await bench.tick(arm=0, hit=(1 << N_CH) - 1)
    out = await bench.tick()
    assert out["trig"] == 0 and out["state"] == CAP_IDLE
    # All channels hit at once: one event, every channel's bit is seen.
    for channel in range(N_CH):
        await bench.arm(random_glb(rng, TRIG_PULSE))
        await bench.tick(hit=1 << channel)
        out = await bench.tick()
        assert out["trig"] == 1 and out["state"] == CAP_TRIGGERED, f"hit_i[{channel}] ignored"
        await bench.tick(arm=0)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def states_flush_halt_busy(dut):
    """PRETRIG disarm to IDLE, TRIGGERED disarm to FLUSH to IDLE on ring_empty and wr_idle,
    bus error to HALTED from TRIGGERED and FLUSH, busy_o, configuration latch.
    Cover points: none."""
    rng = random.Random("capture-ctrl-states")
    bench = Bench(dut)
    await bench.start()
    glb = random_glb(rng)
    bench.levels["glb_cfg"] = glb.pack()
    before = bench.last["glb_cfg"] if bench.last else GlbCfg().pack()
    out = await bench.tick(arm=1)
    # The arm cycle passes only ring_base through; glb_cfg_o still shows the
    # old copy (spec 8, 12).
    assert out["arm_start"] == 1 and out["glb_cfg"] == before
    assert out["ring_base"] == glb.ring_base
    await bench.tick(glb_cfg=random_glb(rng))
    # glb_cfg_i changes after the arm are not taken. store_o is low while
    # ts_clear_o lasts (spec 4.4, changed: it used to be the state alone).
    for _ in range(5):
        out = await bench.tick(glb_cfg=random_glb(rng))
        assert out["glb_cfg"] == glb.pack() and out["busy"] == 1
        assert out["store"] == int(not out["ts_clear"])
        assert out["pretrig"] == 1 and out["drain"] == 0
    assert out["store"] == 1
    await bench.tick(arm=0)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["busy"] == 0 and out["store"] == 0
    assert out["glb_cfg"] == glb.pack()
    # FLUSH ends only when the ring is empty and the writer idle, both together.
    await bench.arm(random_glb(rng))
    await bench.tick(hit=one_hit(rng))
    out = await bench.tick()
    assert out["drain"] == 1 and out["store"] == 1 and out["pretrig"] == 0
    await bench.tick(arm=0, ring_empty=0, wr_idle=0)
    for levels in ({"ring_empty": 1, "wr_idle": 0}, {"ring_empty": 0, "wr_idle": 1},
                   {"ring_empty": 0, "wr_idle": 0}):
        for _ in range(3):
            out = await bench.tick(**levels)
            assert out["state"] == CAP_FLUSH and out["flush"] == 1 and out["drain"] == 1
            assert out["store"] == 0 and out["busy"] == 1
    await bench.tick(ring_empty=1, wr_idle=1)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["busy"] == 0
    # busy_o follows the writer in IDLE.
    out = await bench.tick(wr_idle=0)
    assert out["busy"] == 1
    await bench.tick(wr_idle=1)
    # Bus error from each of the two states that issue bursts. The specification
    # used to list PRETRIG too; it now says HALTED is entered from TRIGGERED or
    # FLUSH only, since no burst is issued before the trigger (spec 7.2); the
    # model treats an error flag in PRETRIG as illegal stimulus.
    for where in (CAP_TRIGGERED, CAP_FLUSH):
        await bench.arm(random_glb(rng))
        await bench.tick(hit=one_hit(rng))
        if where == CAP_FLUSH:
            await bench.tick(arm=0, ring_empty=0)
        await bench.tick()
        assert bench.model.state == where
        await bench.tick(bus_err=1)
        out = await bench.tick()
        assert out["state"] == CAP_HALTED and out["store"] == 0 and out["drain"] == 0
        # HALTED holds; bursts in flight keep busy_o high until the writer is idle.
        out = await bench.tick(wr_idle=0, ring_empty=1, arm=0)
        assert out["state"] == CAP_HALTED and out["busy"] == 1
        out = await bench.tick(wr_idle=1)
        assert out["busy"] == 0
        await bench.arm(random_glb(rng))
        assert bench.model.state == CAP_PRETRIG
        await bench.tick(arm=0)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")


async def to_flush(bench, rng, glb, **levels):
    """Arm with glb, trigger, disarm with the buffer not empty: returns in FLUSH."""
    await bench.arm(glb)
    await bench.tick(hit=one_hit(rng))
    assert bench.model.state == CAP_TRIGGERED
    await bench.tick(arm=0, ring_empty=0, **levels)
    assert bench.model.state == CAP_FLUSH


async def expect_no_arm(bench, cycles, state=CAP_HALTED):
    """Inputs held (arm_i high): no request takes effect, the state holds."""
    for _ in range(cycles):
        out = await bench.tick()
        assert out["arm_start"] == 0 and out["state"] == state, \
            f"cycle {bench.cycle}: an arm took effect with no new rising edge of arm_i"


async def rearm_on_new_edge(bench):
    """arm_i falls and rises with the writer idle: the new edge takes effect at once."""
    out = await bench.tick(arm=0, wr_idle=1)
    assert out["arm_start"] == 0 and out["state"] == CAP_HALTED
    out = await bench.tick(arm=1)
    assert out["arm_start"] == 1 and out["state"] == CAP_HALTED and out["busy"] == 0
    out = await bench.tick()
    assert out["state"] == CAP_PRETRIG and out["ts"] == 0


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def halt_drops_pending_arm(dut):
    """An arm request pending in FLUSH when a bus error halts the controller is dropped;
    only a new rising edge re-arms (spec 7.2). The request raised before and in the halt
    cycle, the writer idle or busy at the halt; a request raised after it is kept.
    Cover: cp_halt_drops_arm."""
    rng = random.Random("capture-ctrl-halt-drops-arm")
    bench = Bench(dut)
    await bench.start()
    # (cycles the request is pending before the error cycle, writer idle then)
    for lead, idle_at_error in ((5, 0), (5, 1), (1, 1), (0, 1), (0, 0), (30, 0)):
        await to_flush(bench, rng, random_glb(rng), wr_idle=0)
        if lead:
            await bench.tick(arm=1)
            for _ in range(lead - 1):
                out = await bench.tick()
                assert out["state"] == CAP_FLUSH and out["arm_start"] == 0
            # The error response arrives while records remain (ring_empty low), so
            # the flush cannot also end in this cycle.
            out = await bench.tick(bus_err=1, wr_idle=idle_at_error)
        else:
            # The rising edge in the very cycle the controller halts: pending then too.
            out = await bench.tick(arm=1, bus_err=1, wr_idle=idle_at_error)
        assert out["state"] == CAP_FLUSH and out["arm_start"] == 0
        out = await bench.tick()
        assert out["state"] == CAP_HALTED
        # Bursts already issued complete; then the writer is idle with arm_i still
        # high: had the request been kept it would take effect here.
        if not idle_at_error:
            await bench.tick(wr_idle=0)
            await bench.tick(wr_idle=1)
        await expect_no_arm(bench, 40)
        dut._log.info("cover: cp_halt_drops_arm (request %d cycles before the error, "
                      "writer %s)", lead, "idle" if idle_at_error else "busy")
        await rearm_on_new_edge(bench)
        await bench.tick(arm=0)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    # A request withdrawn in FLUSH before the error: nothing pending, still no arm
    # until a new edge.
    await to_flush(bench, rng, random_glb(rng), wr_idle=0)
    await bench.tick(arm=1)
    await bench.tick()
    await bench.tick(arm=0)
    await bench.tick(bus_err=1)
    await bench.tick(wr_idle=1)
    await expect_no_arm(bench, 10)
    await bench.tick(arm=1)
    assert bench.last["arm_start"] == 1
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    # The edge one cycle after the halt cycle is new: it is kept and takes effect
    # as soon as the writer is idle (at once, or after bursts in flight).
    for busy_cycles in (0, 6):
        await to_flush(bench, rng, random_glb(rng), wr_idle=0)
        await bench.tick(bus_err=1)
        out = await bench.tick(arm=1, wr_idle=int(busy_cycles == 0))
        assert out["state"] == CAP_HALTED
        if busy_cycles:
            assert out["arm_start"] == 0
            for _ in range(busy_cycles):
                out = await bench.tick()
                assert out["arm_start"] == 0 and out["busy"] == 1
            out = await bench.tick(wr_idle=1)
        assert out["arm_start"] == 1, "a rising edge after the halt was not kept"
        out = await bench.tick()
        assert out["state"] == CAP_PRETRIG
        await bench.tick(arm=0)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def halt_from_triggered(dut):
    """Bus error in TRIGGERED. No request can be pending there (arm_i has been high since
    the arm that started the capture), so arm_i held high never re-arms; an edge made
    after the halt, while bursts finish or with the writer idle, does (spec 7.2).
    Cover: cp_halt_drops_arm."""
    rng = random.Random("capture-ctrl-halt-from-triggered")
    bench = Bench(dut)
    await bench.start()
    for case in ("held", "edge-while-busy", "edge-when-idle", "pulse-in-halted"):
        await bench.arm(random_glb(rng))
        await bench.tick(hit=one_hit(rng))
        for _ in range(rng.randrange(1, 8)):
            out = await bench.tick(wr_idle=int(rng.random() < 0.5), ring_empty=0)
            assert out["state"] == CAP_TRIGGERED
        out = await bench.tick(bus_err=1, wr_idle=0)
        assert out["state"] == CAP_TRIGGERED
        out = await bench.tick()
        assert out["state"] == CAP_HALTED and out["busy"] == 1
        if case == "held":
            await bench.tick(wr_idle=1)
            await expect_no_arm(bench, 40)
            dut._log.info("cover: cp_halt_drops_arm (halt from TRIGGERED, arm_i held)")
            await rearm_on_new_edge(bench)
        elif case == "edge-while-busy":
            await bench.tick(arm=0)
            out = await bench.tick(arm=1)
            assert out["arm_start"] == 0
            for _ in range(5):
                out = await bench.tick()
                assert out["arm_start"] == 0 and out["state"] == CAP_HALTED
            out = await bench.tick(wr_idle=1)
            assert out["arm_start"] == 1, "an edge made in HALTED was dropped"
            await bench.tick()
        elif case == "edge-when-idle":
            await bench.tick(wr_idle=1)
            await rearm_on_new_edge(bench)
        else:
            # Down and up while bursts finish, then down again before the writer is
            # idle: the request is forgotten, as in IDLE.
            await bench.tick(arm=0)
            await bench.tick(arm=1)
            await bench.tick(arm=0)
            out = await bench.tick(wr_idle=1)
            assert out["arm_start"] == 0
            await expect_no_arm(bench, 5)
            await bench.tick(arm=1)
            assert bench.last["arm_start"] == 1
            await bench.tick()
        assert bench.model.state == CAP_PRETRIG
        await bench.tick(arm=0, wr_idle=1, ring_empty=1)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def flush_without_ring(dut):
    """With the latched ring_size below 8 FLUSH ends once the writer is idle although the
    buffer is not empty; with ring_size 8 or more it waits for the buffer. The copy latched
    at arm counts, not glb_cfg_i (spec 7.2). Cover: cp_flush_no_ring."""
    rng = random.Random("capture-ctrl-flush-no-ring")
    bench = Bench(dut)
    await bench.start()
    for size in (0, 7, 4, 1, 0xFFFF_FFFF, 8, 15, 0xFFFF_FFF8):
        glb = random_glb(rng, ring_size=size)
        await to_flush(bench, rng, glb, wr_idle=0)
        # glb_cfg_i changed to the other kind of ring: not taken (latched at arm).
        other = random_glb(rng, ring_size=8 if size < 8 else rng.randrange(8))
        for _ in range(3):
            out = await bench.tick(glb_cfg=other, wr_idle=0, ring_empty=0)
            assert out["state"] == CAP_FLUSH and out["busy"] == 1
        await bench.tick(wr_idle=1)
        out = await bench.tick()
        if size < 8:
            assert out["state"] == CAP_IDLE and out["busy"] == 0, \
                f"ring_size {size:#x}: FLUSH did not end with the writer idle"
            dut._log.info("cover: cp_flush_no_ring (ring_size %#x)", size)
        else:
            for _ in range(10):
                out = await bench.tick()
                assert out["state"] == CAP_FLUSH and out["busy"] == 1, \
                    f"ring_size {size:#x}: FLUSH ended with records still held"
            await bench.tick(ring_empty=1)
            out = await bench.tick()
            assert out["state"] == CAP_IDLE
        await bench.tick(ring_empty=1)
    # An arm request waiting through a flush without a ring takes effect once the
    # writer is idle, with the configuration pending then.
    await to_flush(bench, rng, random_glb(rng, ring_size=0), wr_idle=0)
    bench.levels["glb_cfg"] = random_glb(rng).pack()
    await bench.tick(arm=1)
    for _ in range(4):
        out = await bench.tick()
        assert out["state"] == CAP_FLUSH and out["arm_start"] == 0
    await bench.tick(wr_idle=1)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["arm_start"] == 1
    dut._log.info("cover: cp_flush_no_ring (arm request waiting through it)")
    out = await bench.tick()
    assert out["state"] == CAP_PRETRIG and out["glb_cfg"] == bench.levels["glb_cfg"]


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def reset_in_operation(dut):
    """Reset asserted in PRETRIG, TRIGGERED (trig_o high), FLUSH and HALTED: every output
    returns to its reset value at once, and the unit restarts from IDLE with ts_o 0;
    cover: cp_reset_in_operation."""
    rng = random.Random("capture-ctrl-reset-in-operation")
    bench = Bench(dut)
    await bench.start()
    for where in (CAP_PRETRIG, CAP_TRIGGERED, CAP_FLUSH, CAP_HALTED):
        await bench.arm(random_glb(rng, TRIG_LEVEL))
        if where != CAP_PRETRIG:
            await bench.tick(hit=one_hit(rng))
        if where == CAP_FLUSH:
            await bench.tick(arm=0, ring_empty=0, wr_idle=0)
        if where == CAP_HALTED:
            await bench.tick(bus_err=1)
        for _ in range(rng.randrange(1, 6)):
            await bench.tick()
        assert bench.model.state == where
        await bench.reset_in_operation()
        dut._log.info("cover: cp_reset_in_operation (in %s)", STATE_NAMES[where])
        for cycle in range(5):
            out = await bench.tick()
            assert out["state"] == CAP_IDLE and out["ts"] == cycle and out["trig"] == 0


class RandomEnvironment:
    """Writer, ring and channels as the controller sees them, drawn at random."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng

    def next_inputs(self):
        rng, model, levels = self.rng, self.bench.model, self.bench.levels
        changes = {}
        if rng.random() < 0.04:
            changes["arm"] = 1 - levels["arm"]
        if rng.random() < 0.05:
            changes["wr_idle"] = int(rng.random() < 0.7)
        if rng.random() < 0.05:
            changes["ring_empty"] = int(rng.random() < 0.6)
        if rng.random() < 0.02:
            # One in five without a ring, so FLUSH also ends on wr_idle alone.
            small = rng.randrange(8) if rng.random() < 0.2 else None
            changes["glb_cfg"] = random_glb(rng, ring_size=small).pack()
        changes["hit"] = rng.getrandbits(N_CH) if rng.random() < 0.05 else 0
        arm = changes.get("arm", levels["arm"])
        pending = model.pending(arm)
        wr_idle = changes.get("wr_idle", levels["wr_idle"])
        if pending and model.state in (CAP_IDLE, CAP_HALTED) and wr_idle:
            # The writer clears its sticky error at the end of the arm_start cycle.
            self.clear_bus_err = True
        elif getattr(self, "clear_bus_err", False):
            changes["bus_err"] = 0
            self.clear_bus_err = False
        elif (not levels["bus_err"] and model.state in (CAP_TRIGGERED, CAP_FLUSH)
              and model.has_ring() and rng.random() < 0.01
              and (arm == levels["arm"] or model.state == CAP_FLUSH) and not changes["hit"]
              and not (changes.get("ring_empty", levels["ring_empty"]) and wr_idle)):
            # An error response (none without a ring: no burst is ever issued); never
            # in the same cycle as a disarm, a hit or the end of a flush, whose order
            # against a bus error the spec leaves open. A rising edge of arm_i in
            # FLUSH may come with it: that request is dropped (spec 7.2).
            changes["bus_err"] = 1
        return changes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_against_model(dut):
    """Random arm, hit, writer and ring levels cycle by cycle against CtrlModel, with resets
    in operation; cover: cp_reset_in_operation."""
    rng = random.Random("capture-ctrl-random")
    bench = Bench(dut)
    await bench.start()
    env = RandomEnvironment(bench, rng)
    seen = set()
    dropped_at_halt = flush_ends_no_ring = 0
    for cycle in range(60000):
        if cycle in (20000, 40000):
            await bench.reset_in_operation()
            env.clear_bus_err = False
            dut._log.info("cover: cp_reset_in_operation (state %s before)",
                          STATE_NAMES[bench.last["state"]])
        changes = env.next_inputs()
        arm = changes.get("arm", bench.levels["arm"])
        request = bench.model.pending(arm)
        out = await bench.tick(**changes)
        seen.add((out["state"], bench.model.state))
        if request and bench.model.state == CAP_HALTED and out["state"] != CAP_HALTED:
            dropped_at_halt += 1
        if (out["state"] == CAP_FLUSH and bench.model.state == CAP_IDLE
                and not bench.levels["ring_empty"]):
            flush_ends_no_ring += 1
    transitions = sorted(f"{STATE_NAMES[a]}->{STATE_NAMES[b]}" for a, b in seen if a != b)
    dut._log.info("random: state transitions seen %s", transitions)
    dut._log.info("random: %d requests dropped at a halt, %d flushes ended without a ring",
                  dropped_at_halt, flush_ends_no_ring)
    assert dropped_at_halt and flush_ends_no_ring, "random stimulus missed a spec 7.2 corner"
    dut._log.info("cover: cp_halt_drops_arm (random)")
    dut._log.info("cover: cp_flush_no_ring (random)")
    for needed in ("IDLE->PRETRIG", "PRETRIG->TRIGGERED", "PRETRIG->IDLE", "TRIGGERED->FLUSH",
                   "FLUSH->IDLE", "TRIGGERED->HALTED", "FLUSH->HALTED", "HALTED->PRETRIG"):
        assert needed in transitions, f"random stimulus never made {needed}"


def capture_glb(rng, trig_count=0, post_count=0, trig_mode=TRIG_LEVEL):
    glb = random_glb(rng, trig_mode)
    glb.trig_count = trig_count
    glb.post_count = post_count
    return glb


async def events(bench, count, rng, gap=(0, 3)):
    """``count`` trigger events (random channel sets), idle cycles between."""
    outs = []
    for _ in range(count):
        for _ in range(rng.randint(*gap)):
            await bench.tick()
        outs.append(await bench.tick(hit=rng.randrange(1, 1 << N_CH)))
    return outs


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def nth_event(dut):
    """trig_count 0, 1, 2, 3, 300 and 65535 (spec 5.3): the first n-1 events only count
    down (no trig_o, no TRIGGERED, fire_o low), the n-th fires and every later one too;
    fire_o is the flop gated by capture (low with arm_i low and outside PRETRIG and
    TRIGGERED); several channels in one cycle are one event; hits in IDLE, HALTED or
    with arm_i low are no events; an arm reloads the count from the pending copy.
    Cover points: cp_trig_nth."""
    rng = random.Random("capture-ctrl-nth-event")
    bench = Bench(dut)
    await bench.start()
    for n, mode in ((0, TRIG_LEVEL), (1, TRIG_PULSE), (2, TRIG_PULSE), (3, TRIG_LEVEL),
                    (300, TRIG_PULSE), (2, TRIG_LEVEL)):
        # Hits before the arm are no events.
        for _ in range(3):
            await bench.tick(hit=rng.randrange(1, 1 << N_CH))
        out = await bench.arm(capture_glb(rng, trig_count=n, trig_mode=mode))
        assert out["fire"] == int(n <= 1), f"n={n}: fire_o after arm {out['fire']}"
        before = max(n, 1) - 1
        outs = await events(bench, before, rng)
        for k, ev in enumerate(outs):
            assert ev["event"] == 1 and ev["firing"] == 0, f"n={n}: event {k + 1} fired"
        out = await bench.tick()
        assert out["state"] == CAP_PRETRIG and out["trig"] == 0
        assert out["fire"] == 1, f"n={n}: fire_o low before the n-th event"
        # arm_i low for a cycle would end PRETRIG; instead check the capture gate
        # in TRIGGERED below. The n-th event fires.
        fired = await bench.tick(hit=rng.randrange(1, 1 << N_CH))
        assert fired["firing"] == 1
        out = await bench.tick()
        assert out["trig"] == 1 and out["state"] == CAP_TRIGGERED
        # Later events fire too (PULSE: one clock each).
        for _ in range(3):
            out = await bench.tick(hit=rng.randrange(1, 1 << N_CH))
            assert out["firing"] == 1
        out = await bench.tick()
        assert out["trig"] == 1
        # Disarm: fire_o and capture_o low in FLUSH; a hit there is no event.
        out = await bench.tick(arm=0)
        assert out["capture"] == 0 and out["fire"] == 0
        out = await bench.tick(hit=1)
        assert out["state"] == CAP_FLUSH and out["event"] == 0 and out["fire"] == 0
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    dut._log.info("cover: cp_trig_nth (controller: 0, 1, 2, 3, 300)")
    # Disarm before the n-th event: no trigger; the next arm starts the count again.
    await bench.arm(capture_glb(rng, trig_count=4))
    await events(bench, 3, rng)
    out = await bench.tick(arm=0)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["trig"] == 0
    await bench.arm(capture_glb(rng, trig_count=2))
    ev = await events(bench, 1, rng)
    assert ev[0]["firing"] == 0
    ev = await events(bench, 1, rng)
    assert ev[0]["firing"] == 1
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    # The largest count: 65534 events before the firing one.
    await bench.arm(capture_glb(rng, trig_count=0xFFFF, trig_mode=TRIG_PULSE))
    await events(bench, 0xFFFE, rng, gap=(0, 0))
    out = await bench.tick()
    assert out["fire"] == 1 and out["trig"] == 0
    ev = await events(bench, 1, rng)
    assert ev[0]["firing"] == 1
    await bench.tick(arm=0)


async def store(bench, trig=0, **levels):
    """One cycle in which the buffer writes a record (stored_i)."""
    return await bench.tick(stored=1, stored_trig=trig, **levels)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def post_count_stop(dut):
    """post_count (spec 7.3): records stored before the trigger record do not count,
    the trigger record itself does not, each later stored record does; on the
    post_count-th the state goes to FLUSH with nothing taken (store_o and flush_capt_o
    low), the flush ends without waiting for frames in flight and done_o sets with
    FLUSH -> IDLE, holds with arm_i high, clears at the next arm; post_count 0: no
    limit; stored_trig in PRETRIG is not the trigger record; a count completing in
    FLUSH after a disarm ends on the count; a bus error after the stop halts with
    done_o low. Cover points: cp_post_count_stop."""
    rng = random.Random("capture-ctrl-post-count")
    bench = Bench(dut)
    await bench.start()
    for post in (1, 2, 5, 40):
        await bench.arm(capture_glb(rng, post_count=post))
        # PRETRIG records, one even with its trigger bit (not possible from the
        # channels, but the count must not start from it).
        for k in range(4):
            await store(bench, trig=int(k == 2))
        await bench.tick(hit=one_hit(rng))
        # Records of other channels between the event and the trigger record.
        for _ in range(3):
            out = await store(bench)
            assert out["state"] == CAP_TRIGGERED and out["count_complete"] == 0
        out = await store(bench, trig=1)
        assert out["count_complete"] == 0, "the trigger record counted itself"
        for k in range(post - 1):
            for _ in range(rng.randint(0, 2)):
                await bench.tick()
            out = await store(bench, trig=rng.getrandbits(1))
            assert out["count_complete"] == 0 and out["state"] == CAP_TRIGGERED, \
                f"post {post}: count complete after {k + 1} records"
        out = await store(bench, inflight=1, ring_empty=0)
        assert out["count_complete"] == 1 and out["state"] == CAP_TRIGGERED
        out = await bench.tick()
        assert out["state"] == CAP_FLUSH and out["store"] == 0 and out["flush_capt"] == 0
        assert out["done"] == 0 and out["capture"] == 0
        # Frames in flight do not hold the flush after the count.
        for _ in range(3):
            out = await bench.tick(push_capt=1)
            assert out["state"] == CAP_FLUSH
        out = await bench.tick(ring_empty=1)
        assert out["state"] == CAP_FLUSH and out["done"] == 0
        out = await bench.tick(inflight=0, push_capt=0)
        assert out["state"] == CAP_IDLE and out["done"] == 1, "done_o after the flush"
        # arm_i still high: no new capture, done_o holds.
        for _ in range(10):
            out = await bench.tick(hit=one_hit(rng))
            assert out["state"] == CAP_IDLE and out["done"] == 1 and out["event"] == 0
        out = await bench.tick(arm=0)
        assert out["done"] == 1
        out = await bench.tick(arm=1)
        assert out["arm_start"] == 1 and out["done"] == 1
        out = await bench.tick()
        assert out["done"] == 0, "done_o not cleared by the arm"
        await bench.tick(arm=0)
        await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    dut._log.info("cover: cp_post_count_stop (controller, 1, 2, 5, 40)")
    # post_count 0: no limit.
    await bench.arm(capture_glb(rng, post_count=0))
    await bench.tick(hit=one_hit(rng))
    await store(bench, trig=1)
    for _ in range(300):
        out = await store(bench)
        assert out["state"] == CAP_TRIGGERED and out["count_complete"] == 0
    await bench.tick(arm=0)
    out = await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    assert out["done"] == 0
    # Count completing in FLUSH after a disarm: done_o at the flush end.
    await bench.arm(capture_glb(rng, post_count=3))
    await bench.tick(hit=one_hit(rng))
    await store(bench, trig=1)
    await store(bench)
    out = await bench.tick(arm=0, push_capt=1, ring_empty=0)
    out = await store(bench)
    assert out["state"] == CAP_FLUSH and out["flush_capt"] == 1 and out["count_complete"] == 0
    out = await store(bench)
    assert out["count_complete"] == 1 and out["flush_capt"] == 1
    out = await bench.tick()
    assert out["state"] == CAP_FLUSH and out["flush_capt"] == 0 and out["stop"] == 1
    out = await bench.tick(ring_empty=1)
    assert out["state"] == CAP_FLUSH
    out = await bench.tick(push_capt=0)
    assert out["state"] == CAP_IDLE and out["done"] == 1
    # A bus error after the stop: HALTED, done_o never.
    await bench.tick(arm=1)
    await bench.tick()
    out = await bench.tick(hit=one_hit(rng))
    await store(bench, trig=1)
    out = await store(bench, ring_empty=0, wr_idle=0)
    assert out["count_complete"] == 0
    await store(bench)
    await store(bench)
    glb_post = GlbCfg.unpack(bench.last["glb_cfg"]).post_count
    assert glb_post == 3
    out = await bench.tick()
    assert out["state"] == CAP_FLUSH and out["stop"] == 1
    await bench.tick(bus_err=1)
    out = await bench.tick(ring_empty=1, wr_idle=1)
    assert out["state"] == CAP_HALTED and out["done"] == 0
    for _ in range(5):
        out = await bench.tick()
        assert out["done"] == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def flush_waits_in_flight(dut):
    """After a disarm FLUSH takes captured pushes (flush_capt_o) and does not end while
    a channel reports inflight or the packer push_capt, even with the buffer empty and
    the writer idle; it ends in the first cycle with all of them clear; without a ring
    it ends on the writer alone. Disarm from PRETRIG goes to IDLE at once whatever is
    in flight. Cover points: cp_flush_waits_in_flight."""
    rng = random.Random("capture-ctrl-flush-in-flight")
    bench = Bench(dut)
    await bench.start()
    for which in ("inflight", "push_capt", "both"):
        await bench.arm(capture_glb(rng))
        await bench.tick(hit=one_hit(rng))
        out = await bench.tick(arm=0)
        assert out["state"] == CAP_TRIGGERED and out["capture"] == 0
        hold = {"inflight": rng.randrange(1, 1 << N_CH)} if which != "push_capt" else {}
        if which != "inflight":
            hold["push_capt"] = 1
        out = await bench.tick(**hold)
        for _ in range(rng.randint(3, 8)):
            out = await bench.tick()
            assert out["state"] == CAP_FLUSH and out["flush_capt"] == 1 and out["store"] == 0
        if which == "both":
            out = await bench.tick(inflight=0)
            assert out["state"] == CAP_FLUSH
            out = await bench.tick()
            assert out["state"] == CAP_FLUSH, "flush ended with push_capt high"
        out = await bench.tick(inflight=0, push_capt=0)
        assert out["state"] == CAP_FLUSH
        out = await bench.tick()
        assert out["state"] == CAP_IDLE and out["done"] == 0
    dut._log.info("cover: cp_flush_waits_in_flight (controller)")
    # No ring: the flush ends on the writer alone.
    await bench.arm(capture_glb(rng))
    bench.model.glb.ring_size  # the latched copy is checked through glb_cfg_o
    glb = random_glb(rng, ring_size=rng.randrange(8))
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    await bench.arm(glb)
    await bench.tick(hit=one_hit(rng))
    await bench.tick(arm=0, inflight=1, push_capt=1, wr_idle=0, ring_empty=0)
    out = await bench.tick()
    assert out["state"] == CAP_FLUSH
    out = await bench.tick(wr_idle=1)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE
    # PRETRIG: a disarm goes to IDLE whatever is in flight.
    await bench.tick(inflight=0, push_capt=0)
    await bench.arm(capture_glb(rng))
    await bench.tick(inflight=1, push_capt=1)
    await bench.tick(arm=0)
    out = await bench.tick()
    assert out["state"] == CAP_IDLE
    await bench.tick(inflight=0, push_capt=0)


class CaptureEnvironment(RandomEnvironment):
    """As RandomEnvironment, plus the channels' inflight, the packer's push_capt, the
    buffer's stored/stored_trig and configurations with trig_count and post_count."""

    def next_inputs(self):
        rng, levels = self.rng, self.bench.levels
        changes = super().next_inputs()
        if "glb_cfg" in changes:
            glb = GlbCfg.unpack(changes["glb_cfg"])
            glb.trig_count = rng.choice([0, 1, 2, 3, 5])
            glb.post_count = rng.choice([0, 1, 2, 4, 9])
            changes["glb_cfg"] = glb.pack()
        if rng.random() < 0.1:
            changes["inflight"] = rng.getrandbits(N_CH) if rng.random() < 0.4 else 0
        if rng.random() < 0.2:
            changes["push_capt"] = int(rng.random() < 0.3)
        # The buffer writes only what it takes: with store_o, or with
        # flush_capt_o and push_capt (spec 7.1).
        arm = changes.get("arm", levels["arm"])
        comb = self.bench.model.comb(arm, changes.get("wr_idle", levels["wr_idle"]))
        push_capt = changes.get("push_capt", levels["push_capt"])
        taken = comb["store"] or (comb["flush_capt"] and push_capt)
        if rng.random() < 0.15 and taken:
            changes["stored"] = 1
            changes["stored_trig"] = int(rng.random() < 0.3)
        elif rng.random() < 0.05 and taken and not comb["pretrig"]:
            # A taken push dropped for a full buffer (TRIGGERED rule only), flagged.
            changes["dropped_trig"] = 1
        return changes


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def random_capture_end(dut):
    """Random arm, hits, writer and ring levels, frames in flight, stored and dropped
    records and configurations with trig_count and post_count, cycle by cycle against CtrlModel,
    with resets in operation. Cover points: cp_trig_nth, cp_post_count_stop,
    cp_flush_waits_in_flight, cp_reset_in_operation."""
    rng = random.Random("capture-ctrl-random-capture-end")
    bench = Bench(dut)
    await bench.start()
    env = CaptureEnvironment(bench, rng)
    seen = {"done": 0, "stop_in_flush": 0, "held_by_flight": 0, "late_fire": 0,
            "trig_lost": 0}
    for cycle in range(60000):
        if cycle in (25000, 45000):
            await bench.reset_in_operation()
            env.clear_bus_err = False
        changes = env.next_inputs()
        done_before = bench.last["done"] if bench.last else 0
        out = await bench.tick(**changes)
        lv = bench.levels
        seen["done"] += int(out["done"] and not done_before)
        seen["stop_in_flush"] += int(out["state"] == CAP_FLUSH and out["count_complete"])
        seen["held_by_flight"] += int(out["state"] == CAP_FLUSH and out["flush_capt"]
                                      and bench.model.state == CAP_FLUSH and lv["ring_empty"]
                                      and lv["wr_idle"])
        seen["late_fire"] += int(out["firing"] and GlbCfg.unpack(out["glb_cfg"]).trig_count > 1)
        seen["trig_lost"] += out["trig_lost"]
    dut._log.info("random capture end: %s", seen)
    assert all(seen.values()), f"random stimulus missed a case: {seen}"
    dut._log.info("cover: cp_trig_nth, cp_post_count_stop, cp_flush_waits_in_flight (random)")


async def drop_trig(bench, **levels):
    """One cycle in which the buffer drops a flagged record for a full buffer."""
    return await bench.tick(dropped_trig=1, **levels)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def trigger_record_dropped(dut):
    """The trigger record dropped for a full buffer (spec 7.1, 7.3): the first flagged
    record the buffer takes, written or dropped, is the trigger record. A dropped one
    starts the post-trigger count (the capture still ends on its count and done_o
    sets), raises trig_lost_o in that cycle only, and a later flagged record, dropped
    or stored, is not taken for it (no second trig_lost_o, the count runs on). A
    flagged drop after a stored trigger record changes nothing; one in FLUSH after a
    disarm counts as well. Cover points: cp_post_count_drops (controller)."""
    rng = random.Random("capture-ctrl-trigger-record-dropped")
    bench = Bench(dut)
    await bench.start()
    for post in (1, 3):
        await bench.arm(capture_glb(rng, post_count=post))
        await store(bench)
        await bench.tick(hit=one_hit(rng))
        # Records of other channels fill the buffer, then the trigger record drops.
        out = await store(bench)
        assert out["state"] == CAP_TRIGGERED and out["trig_lost"] == 0
        out = await bench.tick(dropped_trig=0)
        assert out["trig_lost"] == 0
        out = await drop_trig(bench)
        assert out["trig_lost"] == 1 and out["count_complete"] == 0, "trig_lost_o on the drop"
        # More drops, flagged or not: no second trig_lost_o, not counted.
        out = await drop_trig(bench)
        assert out["trig_lost"] == 0, "trig_lost_o on a later flagged drop"
        out = await bench.tick()
        assert out["trig_lost"] == 0
        for k in range(post):
            # A flagged record stored later is not the trigger record: it counts.
            out = await store(bench, trig=int(k == 0), ring_empty=0)
            assert out["trig_lost"] == 0
            assert out["count_complete"] == int(k == post - 1), \
                f"post {post}: count complete {out['count_complete']} on record {k + 1}"
        out = await bench.tick()
        assert out["state"] == CAP_FLUSH and out["stop"] == 1 and out["store"] == 0
        await bench.tick(ring_empty=1)
        out = await bench.tick()
        assert out["state"] == CAP_IDLE and out["done"] == 1, "done_o after a dropped trigger record"
        await bench.tick(arm=0)
    dut._log.info("cover: cp_post_count_drops (controller: trigger record dropped)")
    # Stored trigger record first, then a flagged drop: no trig_lost_o, the count as usual.
    await bench.arm(capture_glb(rng, post_count=2))
    await bench.tick(hit=one_hit(rng))
    out = await store(bench, trig=1)
    assert out["trig_lost"] == 0
    out = await drop_trig(bench)
    assert out["trig_lost"] == 0, "trig_lost_o after a stored trigger record"
    await store(bench)
    out = await store(bench)
    assert out["count_complete"] == 1
    await bench.tick()
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["done"] == 1
    await bench.tick(arm=0)
    # Dropped in FLUSH after a disarm (a captured frame): trig_lost_o, and the count
    # completing in FLUSH ends the capture on its count.
    await bench.arm(capture_glb(rng, post_count=2))
    await bench.tick(hit=one_hit(rng))
    await bench.tick(arm=0, push_capt=1, ring_empty=0)
    out = await bench.tick()
    assert out["state"] == CAP_FLUSH and out["flush_capt"] == 1
    out = await drop_trig(bench)
    assert out["trig_lost"] == 1, "trig_lost_o for a drop in FLUSH"
    await store(bench)
    out = await store(bench)
    assert out["count_complete"] == 1 and out["state"] == CAP_FLUSH
    out = await bench.tick(push_capt=0, ring_empty=1)
    assert out["stop"] == 1
    out = await bench.tick()
    assert out["state"] == CAP_IDLE and out["done"] == 1
    # post_count 0: a dropped trigger record still raises trig_lost_o; no limit.
    await bench.arm(capture_glb(rng, post_count=0))
    await bench.tick(hit=one_hit(rng))
    out = await drop_trig(bench)
    assert out["trig_lost"] == 1
    for _ in range(20):
        out = await store(bench, trig=rng.getrandbits(1))
        assert out["count_complete"] == 0 and out["state"] == CAP_TRIGGERED
    # In PRETRIG (not a drop the buffer can make, but the input must not count)
    # and in IDLE: nothing.
    await bench.tick(arm=0)
    await bench.until(lambda o: o["state"] == CAP_IDLE, 5, "IDLE")
    out = await drop_trig(bench)
    assert out["trig_lost"] == 0
    await bench.arm(capture_glb(rng, post_count=1))
    out = await drop_trig(bench)
    assert out["trig_lost"] == 0 and out["state"] == CAP_PRETRIG
    await bench.tick(hit=one_hit(rng))
    out = await store(bench, trig=1)
    assert out["trig_lost"] == 0
    out = await store(bench)
    assert out["count_complete"] == 1, "a PRETRIG drop started the count"
    await bench.tick()
    await bench.tick()
    await bench.tick(arm=0)
