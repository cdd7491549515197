"""filter_len shrunk (15 -> 2, 15 -> 0) by an apply while a stray SCLK
change is inside the filter, chip select inactive (spec 2.2, 9): the
shrink waits until the change has passed the filter under length 15 and is
adopted in the first cycle in which no filter holds a change; stray_cnt_o
in every cycle, trig_o and a capture after it against the model.
"""
BUILD = {
    "toplevel": "tb_odeon_spi",
    "sources": ["rtl/spi/odeon_spi.f", "tests/spi/spi_cfg_flat.sv", "tests/spi/tb_odeon_spi.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles

from spi_bench import BusCfg, GlbCfg, SpiBench, mode0_transfer, sample_cycle
from model.spi_model import SCLK

WIDTH = 8
# the filter length before each shrink
LONG = 15
# spec 3.1: a line change first sampled at the end of cycle s is on the
# synchronized line in cycle s + 2
SYNC_LATENCY = 2


@cocotb.test()
async def test_shrink_with_edge_inside(dut):
    """Per shrink (15 -> 2, 15 -> 0) and per delay of the apply after the
    raw clock change (2 to 9 cycles, all inside a length of 15): a raw SCLK
    change with chip select inactive, the apply, then a mode-0 transfer of
    two words under the new length. On the model, read from spec 2.2: the
    change, first sampled at the end of cycle s, is held by the clock's
    filter from s + 2 to s + 16, the apply waits at the decoder's idle point
    in every cycle from the one after it to s + 16 and is adopted in s + 17,
    the cycle in which the change shows on the conditioned clock (a stray
    edge). Memory, trig_o and stray_cnt_o against the model over the whole
    run. Cover point: cp_cfg_hold_filter (held, then adopted in the first
    cycle in which no filter holds a change)."""
    bench = SpiBench(dut, "spi-cover-filter-shrink")
    rng = bench.rng
    await bench.start()
    glb = GlbCfg(ring_base=0x7400_0000, ring_size=1 << 16, pre_depth=32, flush_timeout=5)
    bench.clear_memory(glb.ring_base, 1 << 14)
    long_bus = BusCfg(enable=1, width=WIDTH, filter_len=LONG, trig_word_n=1)
    await bench.apply(long_bus, glb)
    await ClockCycles(dut.clk_i, 20)
    await bench.set_arm(1)
    await ClockCycles(dut.clk_i, 20)
    cases = []
    for new_len in (2, 0):
        for delay in range(2, 10):
            await bench.apply(long_bus, glb)
            await ClockCycles(dut.clk_i, 40)
            # a raw clock change, first sampled at the end of cycle s
            k = bench.cycle_now() + 3
            t_change = bench.edge_ps(k) / 1000 - 7
            sampled = sample_cycle(bench, t_change)
            wave = bench.wave(0)
            wave.set(t_change, SCLK, 1 - bench.levels[SCLK])
            await bench.play(wave)
            while bench.cycle_now() < k + delay:
                await ClockCycles(dut.clk_i, 1)
            await bench.apply(BusCfg(enable=1, width=WIDTH, filter_len=new_len, trig_word_n=1),
                              glb)
            applied = bench.apply_log[-1][0]
            assert sampled + SYNC_LATENCY <= applied + 1 < sampled + SYNC_LATENCY + LONG, \
                f"bench: the apply in {applied} is not inside the filter of the change in {sampled}"
            cases.append((new_len, delay, sampled, applied))
            await ClockCycles(dut.clk_i, 30)
            # the clock back to idle (low), then a transfer under the new length
            wave = bench.wave(40)
            wave.set(wave.t, SCLK, 0)
            t_cs = wave.t + 200
            bits = [[rng.randrange(2) for _ in range(2 * WIDTH)] for _ in range(2)]
            _, t_rel = mode0_transfer(wave, t_cs, t_cs + 87, 100, bits[0], bits[1])
            wave.t = t_rel + 400
            await bench.play(wave)
            await ClockCycles(dut.clk_i, 40)
    await bench.disarm_and_drain()
    pred = bench.predict()
    assert len(pred.sessions) == 1, f"{len(pred.sessions)} captures in the model"
    bench.check_session(pred.sessions[0], glb)
    bench.check_trig(pred)
    bench.check_stray(pred)
    bench.check_axi()
    for new_len, delay, sampled, applied in cases:
        where = f"15 -> {new_len}, applied {delay} cycles after the change"
        passed = sampled + SYNC_LATENCY + LONG
        not_held = [n for n in range(applied + 1, passed) if not pred.outs[n]["held_change"]]
        assert not not_held, f"{where}: model: the apply not held in cycles {not_held}"
        changes = [n for n in range(applied + 1, applied + 40) if pred.outs[n]["change"]]
        assert changes[:1] == [passed], \
            f"{where}: model: change in cycles {changes}, the clock change passes in {passed}"
        assert pred.outs[passed]["cond"][SCLK] != pred.outs[passed - 1]["cond"][SCLK], \
            f"{where}: model: no conditioned clock edge in the adoption cycle {passed}"
    bench.log.info("%d shrinks held by a clock change inside the filter", len(cases))
    bench.cover("cp_cfg_hold_filter")
