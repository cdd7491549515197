"""Target 3 at the top level: pulses shorter than two oversample ticks never
start a frame and never change a data bit. odeon_trig with its default
parameters (and at OVERSAMPLE 8, ACC_W 32), channel 0 at 115,200 baud 8N1,
idle_gap 2, every frame a hit; the longest pulse under 2P clocks (ceil(2P)
clock samples) placed on the three ticks it can reach, from the spec's
accumulator rule: on the idle line before a frame (its gap flag stays set)
and in data bit 3 of 0xFF just before its sample tick (the bit stays 1).
Lines bit-banged per cycle, the pulses through the bench's glitch injector;
memory and trig_o against the models and the spec's values directly.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [{"name": "default"},
                 {"name": "os8", "parameters": {"OVERSAMPLE": 8, "ACC_W": 32}}],
    "timeout_s": 600,
}

import math
from bisect import bisect_left

import cocotb
from cocotb.triggers import ClockCycles

from model import rx_model
from model.trig_model import clamp_ch_cfg
from model.ot_types import PAR_NONE, TRIG_LEVEL, ChCfg, GlbCfg, Record
from top_bench import ACC_W, N_CH, OVERSAMPLE, TopBench, TxFormat, channel_cfg
from test_top_start_edge import CycleDriver, on_whole_ns

FMT = TxFormat(115_200, 8, PAR_NONE, 0)
F_CLK = 50_000_000
BIT_CLOCKS = F_CLK / FMT.baud          # 434.03 clocks
# The increments of section 3 for 115,200 baud: x16 at ACC_W 24, x8 at ACC_W 32.
BAUD_INC = {16: 618_475, 8: 79_164_837}
IDLE_GAP = 2
# Tick samples from the first low tick sample of a clean start bit to the
# sample tick of data bit k (spec 4.3: the filter flips on the third low
# tick, a + 2; the samples count from the next tick; at 8x lead is 0).
FIRST_DATA_SAMPLE = {16: 2 + 24, 8: 2 + 12}
SAMPLED_BIT = 3
WATCHDOG_CYCLES = 400_000


def predicted_ticks(bench, end_cycle):
    """Channel 0's tick cycles below end_cycle by the accumulator rule (spec
    section 3): acc from 0 at reset, the active baud_inc from the cycle after
    each adoption; the adoptions from the configuration model (spec 2.3)."""
    model = rx_model.RxModel(OVERSAMPLE, ACC_W)
    for cycle, chans, _ in bench.apply_log:
        model.set_cfg(cycle + 1, chans[0])
    model.run(bench.transitions()[0], end_cycle)
    schedule = [(-1, 0)]
    for adopt in model.adopt_cycles:
        pending = [raw for cycle, raw in model.pending if cycle <= adopt][-1]
        schedule.append((adopt + 1, clamp_ch_cfg(pending, ACC_W).baud_inc))
    return rx_model.tick_cycles(schedule, end_cycle, ACC_W)


def three_tick_run(ticks, index, gap):
    """Ticks index, index + 1 and index + 2 are ``gap`` clocks apart."""
    return ticks[index + 1] - ticks[index] == gap and ticks[index + 2] - ticks[index + 1] == gap


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def t3_top_pulse_under_two_ticks(dut):
    """After a first frame and six bit times of idle line, rx_i low for
    ceil(2P) clock samples (55 at 16x, 2P = 54.25; 109 at 8x, 2P = 108.5) so
    that the synchronized line is low on three ticks and no clock sample
    beyond them; 1.5 bit times later the frame 0x5A: no frame started, so
    its record has the gap flag (idle_gap 2). Then 0xFF with the same pulse
    on the three ticks just before data bit 3's sample tick: the record
    holds 0xFF. Cover: cp_rx_t3_top."""
    bench = TopBench(dut, "top-t3-glitch")
    bench.fmt[0] = FMT
    await on_whole_ns()
    await bench.start()
    period = (1 << ACC_W) / BAUD_INC[OVERSAMPLE]
    samples = math.ceil(2 * period)
    gap = samples // 2
    assert 2 * gap + 1 == samples and samples > 2 * period > samples - 1
    ch0 = channel_cfg(FMT, pat_len=1, pat_byte=[0, 0, 0, 0], pat_mask=[0, 0, 0, 0],
                      idle_gap=IDLE_GAP)
    assert ch0.baud_inc == BAUD_INC[OVERSAMPLE], f"baud_inc {ch0.baud_inc}"
    chans = [ch0] + [ChCfg() for _ in range(N_CH - 1)]
    glb = GlbCfg(ring_base=0x0010_0000, ring_size=8 * 64, pre_depth=8, trig_mode=TRIG_LEVEL,
                 flush_timeout=0)
    bench.clear_memory(glb.ring_base, glb.ring_size)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 40)
    await bench.set_arm(1)

    driver = CycleDriver(bench)
    first = bench.cycle_now() + round(3 * BIT_CLOCKS)
    end = driver.frame(0, first, 0x33, BIT_CLOCKS)
    horizon = end + round(40 * BIT_CLOCKS)
    ticks = predicted_ticks(bench, horizon)
    # (a) The pulse on the idle line: sync low in cycles t .. t + 2 gap, the
    # ticks t, t + gap, t + 2 gap; rx_i is sampled one cycle earlier.
    index = bisect_left(ticks, end + round(6 * BIT_CLOCKS) + 1)
    while not three_tick_run(ticks, index, gap):
        index += 1
    idle_pulse = ticks[index]
    driver.pulse(0, idle_pulse - 1, samples)
    second = idle_pulse - 1 + samples + round(1.5 * BIT_CLOCKS)
    end = driver.frame(0, second, 0x5A, BIT_CLOCKS)
    # (b) 0xFF, its start placed so that the three ticks before data bit 3's
    # sample tick are gap clocks apart.
    third = end + round(3 * BIT_CLOCKS)
    while True:
        low = bisect_left(ticks, third + 1)     # first tick with sync low
        sample = low + FIRST_DATA_SAMPLE[OVERSAMPLE] + OVERSAMPLE * SAMPLED_BIT
        if three_tick_run(ticks, sample - 3, gap):
            break
        third += 1
    bit_pulse = ticks[sample - 3]
    assert ticks[sample - 1] == bit_pulse + 2 * gap
    driver.frame(0, third, 0xFF, BIT_CLOCKS)
    driver.pulse(0, bit_pulse - 1, samples)
    await driver.run()
    await ClockCycles(dut.clk_i, round(3 * BIT_CLOCKS))
    await bench.disarm_and_drain(WATCHDOG_CYCLES)

    pred = bench.predict()
    session = pred.sessions[-1]
    # The stimulus is the one meant: on the recorded line, the synchronized
    # line is low exactly in cycles t .. t + 2 gap, on three ticks.
    meta = rx_model.Levels(bench.transitions()[0])
    ticks = predicted_ticks(bench, pred.end_cycle)
    for t in (idle_pulse, bit_pulse):
        low = [c for c in range(t - 2 * samples, t + 2 * samples) if meta.at(c - 1) == 0]
        assert low == list(range(t, t + samples)), f"pulse at {t}: sync low in {low[:3]}.."
        on_ticks = [c for c in ticks if t <= c < t + samples]
        assert on_ticks == [t, t + gap, t + 2 * gap], f"pulse at {t}: ticks {on_ticks}"
    # The requirement's values first, read from memory, then memory and
    # trig_o against the models.
    records = [Record.unpack(r) for r in bench.memory_records(
        glb.ring_base, glb.ring_size, int(dut.wr_ptr_o.value), int(dut.wrap_o.value))]
    got = [(r.channel, r.data, r.gap) for r in records]
    assert [(c, d) for c, d, _ in got] == [(0, 0x33), (0, 0x5A), (0, 0xFF)] \
        and got[1][2] == 1, (
            f"records (channel, data, gap) {got}: expected 0x5A with gap 1 (the idle-line "
            f"pulse of {samples} samples starts no frame) and 0xFF (the pulse in data bit 3 "
            f"changes no bit)")
    assert not any(f.start_cycle in range(idle_pulse, second) for f in pred.frames[0]), \
        "the model starts a frame at the idle-line pulse"
    bench.check_session(session, glb)
    bench.check_trig(pred, first=session.arm_cycle)
    bench.check_axi()
    dut._log.info("OVERSAMPLE %d: %d-sample pulses (2P = %.2f clocks) on ticks %d, +%d, +%d: "
                  "no start on the idle line (0x5A gap %d), data bit 3 of 0xFF kept (%#x)",
                  OVERSAMPLE, samples, 2 * period, idle_pulse, gap, 2 * gap, records[1].gap,
                  records[2].data)
    bench.cover("cp_rx_t3_top")
