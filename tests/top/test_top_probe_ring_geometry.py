"""Memory ring geometry at top level: a ring length that is not a multiple of
the burst, a ring crossing a 4 KB boundary in its middle, a base that is not
4 KB aligned, ring_base/ring_size bits 2:0 set, and pre_depth 0 and above
PRE_DEPTH; bursts, memory and wr_ptr_o against spec 8 and the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
    "variants": [
        {"name": "default"},
        {"name": "pre16_burst8", "parameters": {"PRE_DEPTH": 16, "BURST_LEN": 8}},
    ],
}

import os

import cocotb

from model.ot_types import PAR_EVEN, PAR_NONE
from probe_bench import BURST_LEN, PRE_DEPTH, GlbCfg, ProbeBench, TxFormat
from probe_capture import run_capture

TRIG = 0x96
FORMATS = [TxFormat(2_000_000, 8, PAR_NONE, 0), TxFormat(1_000_000, 8, PAR_EVEN, 0),
           TxFormat(1_250_000, 8, PAR_NONE, 1), TxFormat(2_000_000, 8, PAR_NONE, 0)]


@cocotb.test()
async def test_ring_geometry(dut):
    """Cover points: cp_axi_split_ring_end, cp_axi_split_4k,
    cp_ring_pre_depth_0_1_32."""
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    bench = ProbeBench(dut, f"probe-ring-geometry-{variant}")
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    words_odd = 2 * BURST_LEN + 5
    cases = [
        ("ring not a multiple of the burst",
         GlbCfg(ring_base=0x4000_0000, ring_size=8 * words_odd, pre_depth=6,
                flush_timeout=0xFFFF), 12),
        ("ring across a 4 KB boundary, base 3 words below it",
         GlbCfg(ring_base=0x4000_1FE8, ring_size=8 * 50, pre_depth=9, flush_timeout=0xFFFF), 12),
        ("ring with a 4 KB boundary 23 words into it",
         GlbCfg(ring_base=0x4000_2F48, ring_size=8 * 50, pre_depth=3, flush_timeout=0xFFFF), 14),
        ("ring_base and ring_size with bits 2:0 set",
         GlbCfg(ring_base=0x4100_0103, ring_size=8 * 29 + 5, pre_depth=4,
                flush_timeout=0xFFFF), 10),
        ("pre_depth 0",
         GlbCfg(ring_base=0x4200_0000, ring_size=8 * 40, pre_depth=0, flush_timeout=0xFFFF), 10),
        ("pre_depth above PRE_DEPTH (63)",
         GlbCfg(ring_base=0x4300_0000, ring_size=8 * 45, pre_depth=63, flush_timeout=0xFFFF), 10),
        ("pre_depth PRE_DEPTH + 1",
         GlbCfg(ring_base=0x4400_0FF0, ring_size=8 * 80, pre_depth=PRE_DEPTH + 1,
                flush_timeout=0), 10),
    ]
    rng = bench.rng
    for what, glb, post in cases:
        bench.random_stalls(0.3, 0.3, 0.3)
        trig_ch = rng.randrange(4)
        pre = max(4, (min(glb.pre_depth, PRE_DEPTH) + 6) // 4)
        pred, session, records, bursts = await run_capture(
            bench, glb, trig_ch, TRIG, pre, post, what)
        if glb.pre_depth in (0, 1) or min(glb.pre_depth, PRE_DEPTH) == 32:
            bench.cover("cp_ring_pre_depth_0_1_32")
        base = glb.ring_base & ~7
        if glb.ring_base & 7 or glb.ring_size & 7:
            assert all(addr % 8 == 0 and addr >= base for _, addr, _, _ in bursts)
        if "4 KB" in what:
            ends = {(addr + 8 * beats) % 4096 for _, addr, beats, _ in bursts}
            assert 0 in ends, f"{what}: no burst ends at the 4 KB boundary"
