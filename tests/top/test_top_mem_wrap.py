"""A memory ring wrap that coincides with the trigger: the pre-trigger
records handed to the writer at the trigger fill the ring exactly, leave room
for only the trigger record, or overrun it, so the wrap happens in the first
bursts after the trigger. Each session's memory must equal the models.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_NONE, GlbCfg, Record
from top_bench import TopBench, TxFormat, channel_cfg

PRE = 12
TRIGGER_BYTE = 0xE7


@cocotb.test()
async def test_mem_wrap_at_trigger(dut):
    """Ring of PRE-1, PRE, PRE+1 and PRE/2 words with PRE pre-trigger records,
    and a ring base just below a 4 KB boundary.
    Cover points: cp_mem_wrap_at_trigger."""
    bench = TopBench(dut, "top-mem-wrap")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(2_000_000, 8, PAR_NONE, 0)
    await bench.start()
    for words, base in ((PRE, 0x0200_0000), (PRE + 1, 0x0200_1000), (PRE - 1, 0x0200_2000),
                        (PRE // 2, 0x0200_3FE0), (PRE + 1, 0x0200_4FD0)):
        bench.random_stalls(0.3, 0.3, 0.3)
        chans = [channel_cfg(bench.fmt[c]) for c in range(4)]
        chans[0].pat_len = 1
        chans[0].pat_byte = [TRIGGER_BYTE, 0, 0, 0]
        chans[0].pat_mask = [0xFF, 0, 0, 0]
        glb = GlbCfg(ring_base=base, ring_size=8 * words, pre_depth=PRE, flush_timeout=0)
        bench.clear_memory(base, 8 * words + 64)
        await bench.apply(chans, glb)
        await ClockCycles(dut.clk_i, 5)
        await bench.set_arm(1)
        await Timer(rng.randrange(1, 20), unit="ns")
        # More than PRE records before the trigger, spread over channels.
        tasks = [cocotb.start_soon(bench.send(c, [(rng.randrange(0xE0), "ok")
                                                  for _ in range(5)])) for c in range(4)]
        for task in tasks:
            await task
        await bench.send(0, [(TRIGGER_BYTE, "ok")])
        await ClockCycles(dut.clk_i, 400)
        await bench.disarm_and_drain()
        pred = bench.predict()
        session = pred.sessions[-1]
        assert len(session.retained) == PRE, f"{len(session.retained)} pre-trigger records kept"
        records = bench.check_session(session, glb)
        bench.check_axi()
        first_after = len(session.retained) + 1
        dut._log.info("ring of %d words: %d pre-trigger records + trigger record, wrap %d",
                      words, PRE, int(dut.wrap_o.value))
        if words <= first_after:
            bench.cover("cp_mem_wrap_at_trigger")
            assert int(dut.wrap_o.value) == 1
        trig = [Record.unpack(r) for r in records if Record.unpack(r).trigger]
        assert [(r.channel, r.data) for r in trig] == [(0, TRIGGER_BYTE)]
