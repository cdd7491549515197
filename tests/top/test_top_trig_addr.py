"""Trigger address (spec 8): trig_addr_o and trig_addr_valid_o against the
models for memory rings that wrap before the trigger record (more pre-trigger
records than ring words), after it (post-trigger records), and exactly at it
(the trigger record on the ring's last word, or on its first word after a
wrap), with random stalls; and an error response on the trigger record's
burst, after which trig_addr_valid_o never sets.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 900,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_NONE
from top_bench import RESP_SLVERR, GlbCfg, TopBench, TxFormat, channel_cfg

TRIGGER_BYTE = 0x96
PRE = 10


async def one_capture(bench, glb, post_frames, inject=None):
    dut = bench.dut
    rng = bench.rng
    chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
    chans[2].pat_len = 1
    chans[2].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
    chans[2].pat_mask = [0xFF, 0, 0, 0]
    bench.clear_memory(glb.ring_base, glb.ring_size + 64)
    bench.inject = {bench.b_seen + k: resp for k, resp in (inject or {}).items()}
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(rng.randrange(1, 20), unit="ns")
    filler = [v for v in range(256) if v != TRIGGER_BYTE]
    tasks = [cocotb.start_soon(bench.send(c, [(rng.choice(filler), "ok") for _ in range(4)]))
             for c in range(4)]
    for task in tasks:
        await task
    # The trigger alone on the lines, so that it is the first post-trigger record.
    await ClockCycles(dut.clk_i, 50)
    await bench.send(2, [(TRIGGER_BYTE, "ok")])
    await ClockCycles(dut.clk_i, 50)
    tasks = [cocotb.start_soon(bench.send(c, [(rng.choice(filler), "ok")
                                              for _ in range(post_frames)]))
             for c in range(4)]
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain()
    pred = bench.predict(bus_err_from_design=bool(inject))
    session = pred.sessions[-1]
    assert session.trigger_cycle is not None, "model saw no trigger"
    return pred, session


@cocotb.test()
async def test_trig_addr(dut):
    """Ring wraps before, at and after the trigger record; an error on its burst.
    Cover points: cp_trig_addr_wrap, cp_mem_wrap_at_trigger, cp_trig_addr_err."""
    bench = TopBench(dut, "top-trig-addr")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, 0)
    await bench.start()
    base = 0x0600_0000
    # (ring words, post frames per channel): the trigger record is record PRE of
    # the write order.
    cases = [(PRE + 1, 0, "trigger record on the ring's last word"),
             (PRE, 0, "trigger record on the first word after the wrap"),
             (PRE - 3, 0, "ring wrapped before the trigger record"),
             (PRE + 1, 4, "trigger record last, wrap right after it"),
             (PRE + 30, 12, "ring wraps after the trigger record"),
             (2 * PRE + 1, 0, "trigger record in the middle, no wrap")]
    for words, post_frames, what in cases:
        bench.random_stalls(0.3, 0.3, 0.3)
        glb = GlbCfg(ring_base=base, ring_size=8 * words, pre_depth=PRE,
                     flush_timeout=rng.choice([0, 25]))
        base += 0x1000
        pred, session = await one_capture(bench, glb, post_frames)
        assert len(session.retained) == PRE
        bench.check_session(session, glb)
        bench.check_axi()
        index = bench.check_trig_addr(pred, session, glb)
        assert index == PRE, f"{what}: trigger record at {index}, expected {PRE}"
        slot = index % words
        dut._log.info("%s: ring of %d words, trigger record at word %d, trig_addr_o %#x", what,
                      words, slot, int(dut.trig_addr_o.value))
        if slot in (0, words - 1):
            bench.cover("cp_trig_addr_wrap")
            bench.cover("cp_mem_wrap_at_trigger")
    # SLVERR on the burst holding the trigger record: never valid. With
    # pre_depth 0 and BURST_LEN beats, the trigger record is in burst 0.
    bench.stalls()
    glb = GlbCfg(ring_base=base, ring_size=0x400, pre_depth=0, flush_timeout=0)
    pred, session = await one_capture(bench, glb, 3, inject={0: RESP_SLVERR})
    assert int(dut.bus_err_o.value) == 1
    bench.check_trig_addr(pred, session, glb, bus_err=True)
    assert int(dut.trig_addr_valid_o.value) == 0
    bench.cover("cp_trig_addr_err")
    # The next arm clears the error; a clean capture gets its address again.
    glb = GlbCfg(ring_base=base + 0x1000, ring_size=8 * 7, pre_depth=PRE, flush_timeout=0)
    bench.inject = {}
    pred, session = await one_capture(bench, glb, 2)
    bench.check_session(session, glb)
    assert bench.check_trig_addr(pred, session, glb) == PRE
