"""Frames of every channel completing within a few cycles of each other, with a
memory that never stalls (spec 7.1, 7.3, 8, 9): at N_CH 8, OVERSAMPLE 8, ACC_W
32, PRE_DEPTH 1, BURST_LEN 1 and MAX_OUTSTANDING 1 the buffer holds one record
of every channel beyond the pre-trigger record, so no record is dropped
although the packer pushes one record a cycle and the writer frees one entry
per burst. All eight lines carry one frame each per round, their start edges
within 3 clocks of each other (one bit pattern, each line delayed by 0 to 3
clocks). The memory is cocotbext-axi's AxiRamWrite with no stalls: AWREADY
and WREADY stay high, and BVALID (OKAY) is high in the second cycle after
the cycle of the burst's last W handshake, one cycle between them (measured
by the test).
Capture A: pre_depth 0, a pattern matching every byte, ten rounds: 80
records, none dropped, ovf_o low, memory equal to the models' prediction and
to the sent bytes. Capture B, twenty times: pre_depth 1, post_count 3, only
channel 0's trigger byte matches, the other seven frames of its round
complete in the same tick: the trigger record is stored, trig_addr_valid_o
sets and trig_addr_o is its address; memory against the models. Capture B
runs after capture A in the same simulation, from a reset of its own
released one simulator step past a whole nanosecond (cocotb starts a test
one step after the one before it ends). The variant uart115200 runs at
115,200 baud, the variant fast at 1 Mbaud (the rule concerns the cycles
right after the frames complete, not the rate).
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [
        {"name": "uart115200", "parameters": {"N_CH": 8, "OVERSAMPLE": 8, "ACC_W": 32,
                                              "PRE_DEPTH": 1, "BURST_LEN": 1,
                                              "MAX_OUTSTANDING": 1}},
        {"name": "fast", "parameters": {"N_CH": 8, "OVERSAMPLE": 8, "ACC_W": 32,
                                        "PRE_DEPTH": 1, "BURST_LEN": 1,
                                        "MAX_OUTSTANDING": 1}},
    ],
    "timeout_s": 900,
}

import os

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.ot_types import PAR_NONE, Record
from probe_bench import (BURST_LEN, DEPTH, MAX_OUTSTANDING, N_CH, PRE_DEPTH, GlbCfg, ProbeBench,
                         TxFormat, channel_cfg, rec_str)
from top_bench import OVERSAMPLE, PERIOD_NS

VARIANT = os.environ.get("OT_TEST_VARIANT", "uart115200")
BAUD = 1_000_000 if VARIANT == "fast" else 115_200
BIT_PS = round(1e12 / BAUD)
PERIOD_PS = 1000 * PERIOD_NS
SKEW_MAX = 3            # clocks between the first and the last start edge of a round
# The channels' ticks share one phase (same increment, same reset): frames whose
# start edges are SKEW_MAX clocks apart complete in the same tick or the next.
TICK_CYCLES = -(-1_000_000_000 // (PERIOD_NS * OVERSAMPLE * BAUD))
DATA_BITS = 8
ROUNDS_A = 10
CAPTURES_B = 20
POST_COUNT_B = 3
TRIGGER_BYTE = 0xA5
END_WAIT = 2000         # cycles from the last round to the end of a capture B
# Cycles from the last W handshake to the B handshake: AxiRamWrite raises
# BVALID at the second rising edge after the one that takes the last beat.
B_LATENCY = 2


class AxiWatch:
    """Per cycle at the falling edge: READY lows, last-beat and B handshakes."""

    def __init__(self, dut):
        self.dut = dut
        self.ready_low = 0
        self.last_beats = []
        self.responses = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            cycle += 1
            if int(dut.rst_ni.value) == 0:
                continue
            if not (int(dut.m_axi_awready.value) and int(dut.m_axi_wready.value)):
                self.ready_low += 1
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value) \
                    and int(dut.m_axi_wlast.value):
                self.last_beats.append(cycle)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.append(cycle)

    def check(self):
        assert self.ready_low == 0, f"AWREADY or WREADY low in {self.ready_low} cycles"
        assert len(self.responses) == len(self.last_beats), \
            f"{len(self.last_beats)} bursts, {len(self.responses)} responses"
        lat = {b - w for w, b in zip(self.last_beats, self.responses)}
        assert lat == {B_LATENCY}, f"B latency (cycles after the last beat) {sorted(lat)}"


async def send_round(bench, data, skews):
    """One frame per channel, 8N1, from one bit pattern: channel c's line
    follows skews[c] clocks after the earliest; returns at the last stop bit's end."""
    dut = bench.dut
    # A quarter period after a falling edge: the harness takes every change at
    # the next falling edge, with no race against the one just past.
    await FallingEdge(dut.clk_i)
    await Timer(PERIOD_PS // 4, unit="ps")
    events = []
    for c in range(N_CH):
        bits = [0] + [(data[c] >> k) & 1 for k in range(DATA_BITS)] + [1]
        level = 1
        for k, bit in enumerate(bits):
            if bit != level:
                events.append((skews[c] * PERIOD_PS + k * BIT_PS, c, bit))
                level = bit
    events.sort()
    now = 0
    for at, c, bit in events:
        if at > now:
            await Timer(at - now, unit="ps")
            now = at
        getattr(dut, f"line{c}_i").value = bit
    end = SKEW_MAX * PERIOD_PS + (DATA_BITS + 2) * BIT_PS
    await Timer(end - now, unit="ps")
    # Idle between rounds: one bit time and a little.
    await Timer(BIT_PS + 7 * PERIOD_PS, unit="ps")


def skews_for(rng):
    """Delays of 0..SKEW_MAX clocks, both extremes on some channel."""
    skews = [rng.randint(0, SKEW_MAX) for _ in range(N_CH)]
    first, last = rng.sample(range(N_CH), 2)
    skews[first], skews[last] = 0, SKEW_MAX
    return skews


def every_byte_cfg(fmt):
    """A one-byte pattern with mask 0: every good frame matches."""
    return channel_cfg(fmt, pat_len=1, pat_byte=[0, 0, 0, 0], pat_mask=[0, 0, 0, 0])


def check_params():
    assert (N_CH, PRE_DEPTH, BURST_LEN, MAX_OUTSTANDING) == (8, 1, 1, 1), \
        "this test needs N_CH 8, PRE_DEPTH 1, BURST_LEN 1, MAX_OUTSTANDING 1"


async def start_bench(dut, name):
    check_params()
    bench = ProbeBench(dut, f"top-simultaneous-{name}-{VARIANT}")
    for c in range(N_CH):
        bench.fmt[c] = TxFormat(BAUD, DATA_BITS, PAR_NONE, 0)
    await bench.start()
    return bench, AxiWatch(dut)


def check_capture_b(bench, index, glb, out):
    """The checks of one capture B, as a list of what failed: the trigger record
    and its address, the count, no drop, memory against the models (predicted
    over the run so far)."""
    what = f"capture B{index}"
    got = bench.read_ring(glb, out["wr_ptr"], out["wrap"])
    flagged = [i for i, r in enumerate(got) if Record.unpack(r).trigger]
    problems = []
    if out["ovf"]:
        problems.append(f"{what}: ovf_o set")
    if not flagged:
        return problems + [f"{what}: no trigger record in memory"]
    trig = Record.unpack(got[flagged[0]])
    if (trig.channel, trig.data) != (0, TRIGGER_BYTE):
        problems.append(f"{what}: first flagged record {rec_str(got[flagged[0]])}")
    if not out["trig_addr_valid"]:
        problems.append(f"{what}: trig_addr_valid_o low")
    elif out["trig_addr"] != glb.ring_base + 8 * flagged[0]:
        problems.append(f"{what}: trig_addr_o {out['trig_addr']:#x}, trigger record at "
                        f"index {flagged[0]}")
    if not out["done"]:
        problems.append(f"{what}: done_o low")
    if len(got) - flagged[0] - 1 != POST_COUNT_B:
        problems.append(f"{what}: {len(got) - flagged[0] - 1} records after the trigger record")
    pred = bench.predict()
    assert len(pred.sessions) == index + 1, f"{what}: model sees {len(pred.sessions)} captures"
    session = pred.sessions[-1]
    records, dropped, ambiguous = session.written(bench.responses(session.arm_cycle))
    if ambiguous or dropped:
        problems.append(f"{what}: model {dropped} dropped, ambiguous {ambiguous}")
    if records != got:
        bench.report_mismatch(got, records)
        problems.append(f"{what}: memory does not match the predicted records")
    # The eight frames of the trigger round completed within a tick and SKEW_MAX cycles.
    trig_frame = next(f for f in pred.frames[0] if f.trigger and f.done_cycle > session.arm_cycle)
    for c in range(N_CH):
        if not any(abs(f.done_cycle - trig_frame.done_cycle) <= TICK_CYCLES + SKEW_MAX
                   for f in pred.frames[c]):
            problems.append(f"{what}: channel {c} not in the trigger round")
    bench.check_trig(pred, session.arm_cycle)
    return problems


@cocotb.test()
async def test_rounds_no_drop(dut):
    """Capture A: ten rounds of eight frames completing together, pre_depth 0, every
    byte a trigger: all 80 records in memory, none dropped, ovf_o low."""
    bench, watch = await start_bench(dut, "a")
    rng = bench.rng
    fmt = bench.fmt[0]
    glb = GlbCfg(ring_base=0x0300_0000, ring_size=0x800, pre_depth=0, flush_timeout=0)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply([every_byte_cfg(fmt) for _ in range(N_CH)], glb)
    await ClockCycles(dut.clk_i, 10)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 20)
    sent = []
    for _ in range(ROUNDS_A):
        data = [rng.randrange(256) for _ in range(N_CH)]
        sent.append(data)
        await send_round(bench, data, skews_for(rng))
    await ClockCycles(dut.clk_i, 50)
    await bench.disarm_and_drain()

    wr_ptr, wrapped = int(dut.wr_ptr_o.value), int(dut.wrap_o.value)
    got = bench.read_ring(glb, wr_ptr, wrapped)
    total = N_CH * ROUNDS_A
    dut._log.info("capture A: %d of %d records in memory, ovf_o %d (buffer of %d entries)",
                  len(got), total, int(dut.ovf_o.value), DEPTH)
    assert int(dut.ovf_o.value) == 0, \
        f"ovf_o set: {len(got)} of {total} records in memory, {total - len(got)} dropped"
    assert len(got) == total, f"{len(got)} of {total} records in memory"
    pred = bench.predict()
    session = pred.sessions[-1]
    assert session.trigger_cycle is not None, "model saw no trigger"
    records, dropped, ambiguous = session.written(bench.responses(session.arm_cycle))
    assert not ambiguous and dropped == 0, f"model: {dropped} dropped, ambiguous {ambiguous}"
    bench.check_ring(glb, records, wr_ptr, wrapped, "capture A")
    for index, data in enumerate(sent):
        chunk = [Record.unpack(r) for r in got[N_CH * index:N_CH * (index + 1)]]
        assert sorted((r.channel, r.data) for r in chunk) == list(enumerate(data)), \
            f"round {index}: {[rec_str(r.pack()) for r in chunk]}, sent {data}"
        assert not any(r.lost or r.parity_err or r.framing_err or r.brk for r in chunk)
        # Every frame of a round completes within SKEW_MAX cycles of the first.
        stamps = [r.ts for r in chunk]
        assert max(stamps) - min(stamps) <= SKEW_MAX, f"round {index}: start edges {stamps}"
    bench.check_axi()
    bench.check_trig(pred, session.arm_cycle)
    watch.check()
    dut._log.info("capture A: %d bursts, B handshake %d cycles after the last beat's",
                  len(watch.responses), B_LATENCY)


@cocotb.test()
async def test_trigger_record_kept(dut):
    """Capture B, twenty times: pre_depth 1, post_count 3, channel 0's frame fires
    while the other seven frames of its round complete in the same tick: the
    trigger record is stored and its address made valid."""
    bench, watch = await start_bench(dut, "b")
    rng = bench.rng
    fmt = bench.fmt[0]
    chans = [channel_cfg(fmt) for _ in range(N_CH)]
    chans[0] = channel_cfg(fmt, pat_len=1, pat_byte=[TRIGGER_BYTE, 0, 0, 0],
                           pat_mask=[0xFF, 0, 0, 0])
    outcomes, problems = [], []
    for index in range(CAPTURES_B):
        glb = GlbCfg(ring_base=0x0400_0000 + 0x1000 * index, ring_size=0x100, pre_depth=1,
                     flush_timeout=0, post_count=POST_COUNT_B)
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 10)
        await bench.set_arm(1)
        await ClockCycles(dut.clk_i, 20 + rng.randrange(8))
        filler = [v for v in range(256) if v != TRIGGER_BYTE]
        rounds = [[rng.choice(filler) for _ in range(N_CH)] for _ in range(3)]
        rounds[1][0] = TRIGGER_BYTE
        for data in rounds:
            await send_round(bench, data, skews_for(rng))
        # The count ends the capture within a few bursts of the last round; a
        # capture that has not ended by then is disarmed and reported below.
        for _ in range(END_WAIT):
            if int(dut.busy_o.value) == 0:
                break
            await ClockCycles(dut.clk_i, 1)
        outcome = {name: int(getattr(dut, name + "_o").value) for name in (
            "done", "ovf", "trig_addr_valid", "trig_addr", "wr_ptr", "wrap")}
        outcomes.append(outcome)
        await bench.set_arm(0)
        await bench.wait_not_busy()
        await ClockCycles(dut.clk_i, 10)
        problems.extend(check_capture_b(bench, index, glb, outcome))

    lost = [k for k, out in enumerate(outcomes) if not out["trig_addr_valid"]]
    dut._log.info("capture B: trigger address valid in %d of %d captures, done_o in %d, "
                  "ovf_o in %d", CAPTURES_B - len(lost), CAPTURES_B,
                  sum(out["done"] for out in outcomes), sum(out["ovf"] for out in outcomes))
    assert not problems, f"{len(problems)} problems, the first: {problems[:4]}"
    bench.check_axi()
    watch.check()
