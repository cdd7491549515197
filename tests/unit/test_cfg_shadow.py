"""Unit test of ot_cfg_shadow (N_CH = 4): pending copy and per-channel flags.

Checks reset values, apply, adopt, apply together with adopt and the
latest-apply-wins rule of spec section 2.3, cycle by cycle against a model.
"""
BUILD = {
    "toplevel": "ot_cfg_shadow",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_cfg_shadow.sv"],
    "timeout_s": 240,
}

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model.ot_types import BAUD_INC_W, ChCfg, GlbCfg, pack_cfg, unpack_cfg

N_CH = 4
RESET_CYCLES = 4
RESET_CFG = pack_cfg([ChCfg() for _ in range(N_CH)], GlbCfg())


class ShadowModel:
    """Pending copy and flags; values are those held during a cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        # Pending flags reset clear: nothing waits to be adopted after reset.
        self.pend = 0
        self.cfg = RESET_CFG

    def step(self, apply, cfg_in, adopt):
        """End-of-cycle update; an apply keeps every flag set (spec 2.3)."""
        if apply:
            self.pend = (1 << N_CH) - 1
            self.cfg = cfg_in
        else:
            self.pend &= ~adopt


def random_cfg(rng):
    chans = [ChCfg(enable=rng.getrandbits(1), baud_inc=rng.getrandbits(BAUD_INC_W),
                   data_bits=rng.getrandbits(4), parity=rng.getrandbits(2),
                   two_stop=rng.getrandbits(1), pat_len=rng.getrandbits(3),
                   pat_byte=[rng.getrandbits(9) for _ in range(4)],
                   pat_mask=[rng.getrandbits(9) for _ in range(4)],
                   trig_parity_en=rng.getrandbits(1), trig_framing_en=rng.getrandbits(1),
                   trig_break_en=rng.getrandbits(1), idle_gap=rng.getrandbits(8))
             for _ in range(N_CH)]
    glb = GlbCfg(ring_base=rng.getrandbits(32), ring_size=rng.getrandbits(32),
                 pre_depth=rng.getrandbits(6), trig_mode=rng.getrandbits(1),
                 flush_timeout=rng.getrandbits(16), post_count=rng.getrandbits(32),
                 trig_count=rng.getrandbits(16))
    return pack_cfg(chans, glb)


async def start(dut):
    dut.rst_ni.value = 0
    dut.cfg_i.value = 0
    dut.apply_i.value = 0
    dut.adopt_i.value = 0
    Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    check(dut, ShadowModel(), "in reset")
    dut.rst_ni.value = 1


def check(dut, model, label):
    pend = int(dut.pend_o.value)
    cfg = int(dut.pend_cfg_o.value)
    assert pend == model.pend, f"{label}: pend_o {pend:04b}, model {model.pend:04b}"
    if cfg != model.cfg:
        got_ch, got_glb = unpack_cfg(cfg, N_CH)
        exp_ch, exp_glb = unpack_cfg(model.cfg, N_CH)
        diffs = [f"ch{i}: {g} != {e}" for i, (g, e) in enumerate(zip(got_ch, exp_ch)) if g != e]
        if got_glb != exp_glb:
            diffs.append(f"glb: {got_glb} != {exp_glb}")
        raise AssertionError(f"{label}: pend_cfg_o differs: " + "; ".join(diffs))


async def run(dut, steps, model, label):
    """steps: list of (apply, cfg, adopt) per cycle; checks every cycle.

    The loop is bounded by the step list, so it cannot hang.
    """
    for index, (apply, cfg_in, adopt) in enumerate(steps):
        await RisingEdge(dut.clk_i)
        dut.apply_i.value = apply
        dut.cfg_i.value = cfg_in
        dut.adopt_i.value = adopt
        await FallingEdge(dut.clk_i)
        check(dut, model, f"{label} cycle {index}")
        model.step(apply, cfg_in, adopt)
    # the effect of the last step
    await RisingEdge(dut.clk_i)
    dut.apply_i.value = 0
    dut.adopt_i.value = 0
    await FallingEdge(dut.clk_i)
    check(dut, model, f"{label} after the last step")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_values(dut):
    """Out of reset: no flag pending, pending copy is ChCfgReset per channel
    and GlbCfgReset; cfg_i alone (no apply) changes nothing."""
    rng = random.Random("cfg-shadow-reset")
    await start(dut)
    model = ShadowModel()
    steps = [(0, random_cfg(rng), 0) for _ in range(5)]
    await run(dut, steps, model, "reset")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_apply_then_adopt(dut):
    """An apply sets every flag and copies cfg_i; each adopt clears only its
    channel's flag; the copy stays until the next apply."""
    rng = random.Random("cfg-shadow-apply-adopt")
    await start(dut)
    model = ShadowModel()
    first = random_cfg(rng)
    steps = [(1, first, 0), (0, random_cfg(rng), 0)]
    for channel in (2, 0, 3, 1):
        steps.append((0, random_cfg(rng), 1 << channel))
        steps.append((0, random_cfg(rng), 0))
    await run(dut, steps, model, "apply-adopt")
    assert model.pend == 0 and model.cfg == first


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_apply_with_adopt(dut):
    """An apply in the same cycle as an adoption leaves that flag set and
    the pending copy is the new one (spec 2.3)."""
    rng = random.Random("cfg-shadow-apply-with-adopt")
    await start(dut)
    model = ShadowModel()
    newer = random_cfg(rng)
    steps = [(1, random_cfg(rng), 0), (0, 0, 0),
             (1, newer, 0b0101), (0, 0, 0), (0, 0, 0b1111), (0, 0, 0)]
    await run(dut, steps, model, "apply-with-adopt")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_two_applies(dut):
    """Two applies before adoption: the latest copy wins, flags stay set.
    Cover: cp_cfg_apply_twice."""
    rng = random.Random("cfg-shadow-two-applies")
    await start(dut)
    model = ShadowModel()
    last = random_cfg(rng)
    steps = [(1, random_cfg(rng), 0), (0, 0, 0), (0, 0, 0b0010), (0, 0, 0),
             (1, last, 0), (0, 0, 0), (0, 0, 0b0001)]
    await run(dut, steps, model, "two-applies")
    assert model.cfg == last
    dut._log.info("cover: cp_cfg_apply_twice")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random(dut):
    """Random applies and adoptions (adoptions only of pending channels, as
    the channels do), with a reset in operation in the middle.
    Cover: cp_cfg_apply_twice."""
    rng = random.Random("cfg-shadow-random")
    await start(dut)
    model = ShadowModel()
    twice = 0
    for phase in range(2):
        steps = []
        pend = model.pend
        for _ in range(400):
            apply = int(rng.random() < 0.1)
            adopt = 0
            if pend and rng.random() < 0.3:
                adopt = pend & rng.getrandbits(N_CH)
            steps.append((apply, random_cfg(rng), adopt))
            # a channel still pending from an earlier apply gets a newer copy
            if apply and pend & ~adopt:
                twice += 1
            pend = (1 << N_CH) - 1 if apply else pend & ~adopt
        await run(dut, steps, model, f"random phase {phase}")
        if phase == 0:
            # reset in operation: every flop returns to its reset value
            await RisingEdge(dut.clk_i)
            dut.rst_ni.value = 0
            dut.apply_i.value = 1
            dut.cfg_i.value = random_cfg(rng)
            await FallingEdge(dut.clk_i)
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            model.reset()
            check(dut, model, "reset in operation")
            dut.apply_i.value = 0
            dut.rst_ni.value = 1
    assert twice > 0
    dut._log.info("cover: cp_cfg_apply_twice (%d times)", twice)
