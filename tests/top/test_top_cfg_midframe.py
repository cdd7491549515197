"""cfg_apply_i in the middle of a frame on one channel while the other three
keep receiving back-to-back traffic: the frame in flight finishes under the
old settings, the channel adopts at its next idle point, and every record
still matches the models. A second phase applies twice within one frame
(the latest apply wins).
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, GlbCfg
from top_bench import TopBench, TxFormat, channel_cfg

OTHERS = {0: TxFormat(1_000_000, 8, PAR_NONE, 0), 2: TxFormat(1_250_000, 8, PAR_EVEN, 0),
          3: TxFormat(2_000_000, 6, PAR_ODD, 1)}
CH1_FORMATS = [TxFormat(500_000, 8, PAR_NONE, 0), TxFormat(2_000_000, 7, PAR_EVEN, 1),
               TxFormat(1_000_000, 9, PAR_ODD, 0), TxFormat(625_000, 5, PAR_NONE, 1)]


@cocotb.test()
async def test_cfg_apply_midframe(dut):
    """Apply during a frame on channel 1, others running.
    Cover points: cp_cfg_apply_midframe, cp_cfg_apply_twice."""
    bench = TopBench(dut, "top-cfg-midframe")
    rng = bench.rng
    for c, fmt in OTHERS.items():
        bench.fmt[c] = fmt
    bench.fmt[1] = CH1_FORMATS[0]
    await bench.start()

    def config(ch1_fmt):
        chans = [channel_cfg(bench.fmt[c] if c != 1 else ch1_fmt) for c in range(4)]
        chans[0].trig_break_en = 1
        return chans

    glb = GlbCfg(ring_base=0x0100_0000, ring_size=0x4000, pre_depth=32, flush_timeout=30)
    await bench.apply(config(CH1_FORMATS[0]), glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    await Timer(9, unit="ns")
    await bench.send(0, [(0, "break")])           # trigger: the rest goes to memory
    running = True

    async def background(channel):
        while running:
            await bench.send(channel, [(rng.randrange(256), "ok") for _ in range(4)])

    tasks = [cocotb.start_soon(background(c)) for c in (0, 2, 3)]
    apply_marks = []
    for step in range(1, len(CH1_FORMATS)):
        old, new = CH1_FORMATS[step - 1], CH1_FORMATS[step]
        await bench.send(1, [(rng.randrange(256), "ok") for _ in range(3)])
        # Start one more frame and apply in its middle.
        frame_ns = (1 + old.data_bits + (old.parity != 0) + 1 + old.two_stop) * 10**9 // old.baud
        sender = cocotb.start_soon(bench.send(1, [(0x5A, "ok")]))
        await Timer(frame_ns // 2 + rng.randrange(40), unit="ns")
        if step == 2:
            # Two applies within the frame: only the second is adopted.
            decoy = TxFormat(1_250_000, 8, PAR_NONE, 0)
            await bench.apply(config(decoy), glb)
            await Timer(frame_ns // 8, unit="ns")
        await bench.apply(config(new), glb)
        apply_marks.append((bench.apply_log[-1][0], step))
        await sender
        bench.set_format(1, new)
        await Timer(3 * 10**9 // old.baud, unit="ns")
        await bench.send(1, [(rng.randrange(1 << new.data_bits), "ok") for _ in range(6)])
    running = False
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 100)
    await bench.disarm_and_drain()

    pred = bench.predict()
    session = pred.sessions[-1]
    bench.check_session(session, glb)
    bench.check_trig(pred)
    bench.check_axi()
    # Each apply came inside a channel-1 frame, which kept its old settings.
    ch1 = pred.frames[1]
    for apply_cycle, step in apply_marks:
        inside = [f for f in ch1 if f.start_cycle <= apply_cycle <= f.done_cycle]
        assert inside, f"apply at cycle {apply_cycle} was not inside a channel-1 frame"
        assert inside[0].cfg.baud_inc == channel_cfg(CH1_FORMATS[step - 1]).baud_inc
        busy_others = [c for c in (0, 2, 3)
                       if any(f.start_cycle <= apply_cycle <= f.done_cycle for f in pred.frames[c])]
        dut._log.info("apply at cycle %d: inside a ch1 frame, others in a frame: %s",
                      apply_cycle, busy_others)
        bench.cover("cp_cfg_apply_midframe")
        if step == 2:
            bench.cover("cp_cfg_apply_twice")
    sent = [d & ((1 << fmt.data_bits) - 1) for _, fmt, d, _ in bench.tx_log[1]]
    assert [f.data for f in ch1] == sent, "channel 1 did not decode what was sent"
    assert all(f.good for f in ch1)
