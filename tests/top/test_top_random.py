"""Random traffic on all four channels, each with its own format, rate,
pattern, error triggers and idle gap, over several arm sessions with random
memory rings, pre-trigger depths, trigger modes and AXI stalls. Every
session's memory and trig_o must equal the models; sigrok-cli cross-checks
every record of the channels without glitches, errors included.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "os8_small", "parameters": {"OVERSAMPLE": 8, "PRE_DEPTH": 16, "BURST_LEN": 4,
                                             "MAX_OUTSTANDING": 1}},
    ],
    "timeout_s": 600,
}

import os

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import GlbCfg, Record
from top_bench import PRE_DEPTH, TopBench
from traffic import random_channel_cfg, random_format, random_frames, send_random

SESSIONS = 3
FRAMES_PER_SESSION = 40
GLITCH_CHANNEL = 3
# sigrok-cli's decoder has no glitch filter, so the glitch channel is the one
# it cannot check; errors and breaks are on every channel.
SIGROK_CHANNELS = [c for c in range(4) if c != GLITCH_CHANNEL]


@cocotb.test()
async def test_random_traffic(dut):
    """Random formats, errors, breaks, glitches and stalls on a fixed seed.
    Cover points: cp_ring_pre_depth_0_1_32, cp_rx_gap (at top level)."""
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    bench = TopBench(dut, f"top-random-{variant}")
    rng = bench.rng
    alphabet = [rng.randrange(32) for _ in range(3)]
    for c in range(4):
        bench.fmt[c] = random_format(rng)
    await bench.start()
    glitch_channel = GLITCH_CHANNEL
    pre_depths = [0, 1, PRE_DEPTH, 40]
    for session_index in range(SESSIONS):
        for c in range(4):
            bench.set_format(c, random_format(rng))
        chans = [random_channel_cfg(rng, bench.fmt[c], alphabet) for c in range(4)]
        # A break trigger on an error channel makes sure every session triggers.
        break_channel = 2 + session_index % 2
        chans[break_channel].trig_break_en = 1
        base = rng.choice([0x1000_0000, 0x2000_0F80, 0x3000_0FF0]) + 8 * rng.randrange(64)
        glb = GlbCfg(ring_base=base, ring_size=8 * rng.choice([16, 37, 64, 200]),
                     pre_depth=pre_depths[session_index % len(pre_depths)],
                     trig_mode=rng.randint(0, 1), flush_timeout=rng.choice([0, 10, 300]))
        bench.random_stalls(rng.random() * 0.5, rng.random() * 0.5, rng.random() * 0.5)
        bench.clear_memory(glb.ring_base, glb.ring_size)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(rng.randrange(1, 20), unit="ns")
        tasks = []
        for c in range(4):
            frames = random_frames(rng, bench.fmt[c], FRAMES_PER_SESSION, alphabet,
                                   error_rate=0.15)
            if c == break_channel:
                frames[FRAMES_PER_SESSION // 3] = (0, "break")
            tasks.append(cocotb.start_soon(send_random(bench, c, frames, rng)))
        # Glitches on one line: mostly one or two clocks, now and then longer.
        bit_ns = 1_000_000_000 // bench.fmt[glitch_channel].baud
        for _ in range(15):
            width = rng.choice([20, 40, 40, 60, 3 * bit_ns // 16, bit_ns // 2])
            tasks.append(cocotb.start_soon(bench.glitch(glitch_channel,
                                                        rng.randrange(1, 400_000), width)))
        for task in tasks:
            await task
        await ClockCycles(dut.clk_i, 100)
        await bench.disarm_and_drain()
        pred = bench.predict()
        session = pred.sessions[-1]
        assert session.trigger_cycle is not None, "session without a trigger"
        dut._log.info("session %d: pre_depth %d, %d retained, %d post, ring %d words, mode %d",
                      session_index, glb.pre_depth, len(session.retained), len(session.post),
                      glb.ring_size // 8, glb.trig_mode)
        if glb.pre_depth in (0, 1, PRE_DEPTH):
            bench.cover("cp_ring_pre_depth_0_1_32")
        records = bench.check_session(session, glb)
        bench.check_trig(pred, first=session.arm_cycle)
        bench.check_axi()
        if any(Record.unpack(r).gap for r in records):
            bench.cover("cp_rx_gap")
        bench.sigrok_check(pred, records, SIGROK_CHANNELS, strict_channels=SIGROK_CHANNELS)
    bench.stalls()
