"""Parameter corners of odeon_trig at top level: N_CH 1 and 8, BURST_LEN 1,
BURST_LEN = PRE_DEPTH = 32, MAX_OUTSTANDING 1, PRE_DEPTH 1. Two captures per
run, memory, bursts and trig_o against the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
    "variants": [
        {"name": "nch1", "parameters": {"N_CH": 1}},
        {"name": "nch8", "parameters": {"N_CH": 8}},
        {"name": "burst1", "parameters": {"BURST_LEN": 1}},
        {"name": "burst32", "parameters": {"BURST_LEN": 32, "PRE_DEPTH": 32}},
        {"name": "maxout1", "parameters": {"MAX_OUTSTANDING": 1}},
        {"name": "predepth1", "parameters": {"PRE_DEPTH": 1, "BURST_LEN": 1}},
    ],
}

import os

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, Record
from probe_bench import (BURST_LEN, N_CH, PRE_DEPTH, GlbCfg, ProbeBench, TxFormat,
                         channel_cfg, greedy_bursts)

BAUDS = [500_000, 1_000_000, 1_250_000, 2_000_000]


def random_format(rng):
    return TxFormat(baud=rng.choice(BAUDS), data_bits=rng.randint(5, 9),
                    parity=rng.choice([PAR_NONE, PAR_EVEN, PAR_ODD]), two_stop=rng.randint(0, 1))


def frames_for(rng, fmt, count, avoid):
    """Good frames with a few parity errors and breaks; no low stop bit, so the
    prediction does not depend on what follows a framing error."""
    kinds = ["parity", "break"] if fmt.parity != PAR_NONE else ["break"]
    out = []
    for _ in range(count):
        data = rng.randrange(1 << fmt.data_bits)
        while data == avoid:
            data = rng.randrange(1 << fmt.data_bits)
        out.append((data, rng.choice(kinds) if rng.random() < 0.08 else "ok"))
    return out


async def traffic(bench, channels, count, avoid, stagger):
    """Frames on the given channels, at once or (stagger) one frame at a time,
    channel after channel, 2 to 6 us apart: at PRE_DEPTH 1 records then reach
    the buffer (DEPTH entries, 8 at four channels) far slower than the
    one-beat bursts free it, so none is dropped and no push races a commit."""
    rng = bench.rng
    if stagger:
        for _ in range(count):
            for c in channels:
                await bench.send(c, frames_for(rng, bench.fmt[c], 1, avoid.get(c)),
                                 gap_ns=rng.randrange(2_000, 6_000))
        return
    tasks = [cocotb.start_soon(bench.send(c, frames_for(rng, bench.fmt[c], count, avoid.get(c)),
                                          gap_ns=rng.choice([0, 0, 1500])))
             for c in channels]
    for task in tasks:
        await task


@cocotb.test()
async def test_parameter_corner(dut):
    """Capture A: pre_depth at PRE_DEPTH, flush_timeout at its maximum so that
    every burst before FLUSH is a full-limit one and the burst sequence is
    exact; capture B: smaller pre_depth, flush_timeout 0, a ring over a 4 KB
    boundary. Cover points: cp_ring_pre_depth_0_1_32, cp_axi_two_outstanding."""
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    bench = ProbeBench(dut, f"probe-params-{variant}")
    rng = bench.rng
    for c in range(N_CH):
        bench.fmt[c] = random_format(rng)
    await bench.start()
    stagger = PRE_DEPTH == 1
    stall = 0.05 if stagger else 0.3
    channels = list(range(N_CH))
    post_count = max(3, 48 // N_CH)
    captures = [
        dict(pre_depth=PRE_DEPTH, flush_timeout=0xFFFF, base=0x1000_0000 + 8 * rng.randrange(64)),
        dict(pre_depth=max(PRE_DEPTH // 2, 1) if PRE_DEPTH > 1 else 1, flush_timeout=0,
             base=0x2000_0FF0 - 8 * rng.randrange(40)),
    ]
    for index, cap in enumerate(captures):
        trig_ch = rng.randrange(N_CH)
        fmt = bench.fmt[trig_ch]
        trig_byte = rng.randrange(1 << fmt.data_bits)
        chans = [channel_cfg(bench.fmt[c]) for c in range(N_CH)]
        chans[trig_ch].pat_len = 1
        chans[trig_ch].pat_byte = [trig_byte, 0, 0, 0]
        chans[trig_ch].pat_mask = [0x1FF, 0, 0, 0]
        total_guess = min(cap["pre_depth"], PRE_DEPTH) + post_count * N_CH + 1
        words = max(3, int(total_guess * rng.uniform(0.5, 0.8)))
        if words % BURST_LEN == 0:
            words += 1
        glb = GlbCfg(ring_base=cap["base"], ring_size=8 * words, pre_depth=cap["pre_depth"],
                     flush_timeout=cap["flush_timeout"])
        bench.clear_memory(glb.ring_base, glb.ring_size + 64)
        bench.random_stalls(stall, stall, stall)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 20)
        await bench.set_arm(1)
        arm_at = bench.cycle_now()
        await Timer(rng.randrange(1, 2000), unit="ns")
        pre_count = max(2, (PRE_DEPTH + 8) // N_CH)
        await traffic(bench, channels, pre_count, {trig_ch: trig_byte}, stagger)
        await bench.send(trig_ch, [(trig_byte, "ok")], gap_ns=3000 if stagger else 0)
        await traffic(bench, channels, post_count, {trig_ch: trig_byte}, stagger)
        await ClockCycles(dut.clk_i, 300)
        await bench.disarm_and_drain()
        disarm_at = bench.arm_log[-1][0] + 1     # first cycle in FLUSH
        await bench.wait_sources()

        pred = bench.predict()
        session = pred.sessions[-1]
        assert session.arm_cycle >= arm_at, "the arm was not predicted where it was made"
        assert session.trigger_cycle is not None, "model saw no trigger"
        records, dropped, ambiguous = session.written(bench.responses(session.arm_cycle))
        assert not ambiguous, f"pushes at {ambiguous} race a commit: stimulus too dense"
        assert int(dut.ovf_o.value) == int(dropped > 0), (
            f"ovf_o {int(dut.ovf_o.value)}, model dropped {dropped} records")
        bench.check_ring(glb, records, int(dut.wr_ptr_o.value), int(dut.wrap_o.value),
                         f"capture {index}")
        kept = min(cap["pre_depth"], PRE_DEPTH)
        assert len(session.retained) == kept, f"{len(session.retained)} pre-trigger records kept"
        if kept in (1, 32):
            bench.cover("cp_ring_pre_depth_0_1_32")
        trig = [Record.unpack(r) for r in records if Record.unpack(r).trigger]
        assert [(r.channel, r.data) for r in trig] == [(trig_ch, trig_byte)]
        bench.check_trig(pred, session.arm_cycle)
        bench.check_axi()
        bursts = bench.check_burst_rules(glb, session.arm_cycle)
        assert sum(b[2] for b in bursts) == len(records), "beats issued differ from records"
        if cap["flush_timeout"] == 0xFFFF:
            got = [(addr, beats) for _, addr, beats, _ in bursts]
            exp = greedy_bursts(glb, len(records))
            assert got == exp, f"bursts {got}, expected {exp}"
            for cycle, addr, beats, limit in bursts:
                assert beats == limit or cycle >= disarm_at, (
                    f"cycle {cycle}: short burst of {beats} (limit {limit}) before FLUSH"
                    f" (disarm sampled in cycle {disarm_at - 1})")
        dut._log.info("capture %d: N_CH %d, %d records, %d bursts, max %d outstanding",
                      index, N_CH, len(records), len(bursts), bench.max_outstanding())
