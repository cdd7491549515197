"""Unit test of os_cfg_shadow against the model (doc/odeon_spi.rst 2.1,
2.2, port list section 12): reset values, apply and the pending flag, the
latest apply wins, an apply in an adoption cycle keeps the flag, adoption
only at an idle point or when the clamped pending bus part equals the
active one ("same", every field and bit), a change only with a difference,
the clamp of width, pat_len and rec_lines on adoption (every other field
and bit copied), glb_cfg_o the pending copy's glb, random apply and idle
sequences with noise on cfg_i, resets in operation in every test. Every
output is compared in every cycle; the spec's own rules (adopt needs pend,
change needs adopt, the active copy moves only after a change and is always
legal) are checked beside the model.
"""
BUILD = {
    "toplevel": "tb_os_cfg_shadow",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/spi/os_pkg.sv",
                "tests/spi/spi_cfg_flat.sv", "rtl/spi/os_cfg_shadow.sv",
                "tests/spi/tb_os_cfg_shadow.sv"],
    "timeout_s": 300,
}

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from model.ot_types import GlbCfg
from model.spi_model import CfgShadow, clamp
from model.spi_unit_model2 import (BUS_RESET, GLB_RESET, bus_unflat, diff_bus, random_bus,
                                   random_glb)


def spec_clamp_fields(raw):
    """Spec 2.1 clamp, the three fields it maps, as the table states them."""
    width = raw.width & 0x1F
    return {"width": 4 if width < 4 else 16 if width > 16 else width,
            "pat_len": min(raw.pat_len & 7, 4),
            "rec_lines": 0 if (raw.rec_lines & 3) == 3 else raw.rec_lines & 3}


class Bench:
    """One cycle per ``step``: inputs after the falling edge, outputs read
    before the next rising edge, compared against CfgShadow."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CfgShadow()
        self.cycle = 0
        self.counts = collections.Counter()
        self.last = None  # outputs of the previous cycle

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive(random_bus(self.rng), random_glb(self.rng), 0, 0)
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        await self.in_reset(2)

    def drive(self, bus, glb, apply, idle):
        dut = self.dut
        dut.bus_cfg_i.value = bus.flat()
        dut.glb_cfg_i.value = glb.pack()
        dut.apply_i.value = apply
        dut.idle_i.value = idle

    def outputs(self):
        dut = self.dut
        return {"pend": int(dut.pend_o.value), "adopt": int(dut.adopt_o.value),
                "change": int(dut.change_o.value), "bus": bus_unflat(int(dut.bus_cfg_o.value)),
                "glb": GlbCfg.unpack(int(dut.glb_cfg_o.value))}

    def check_rules(self, got, where):
        """Spec 2.2 and 2.1 directly: adopt only with pend, change only with
        adopt, the active copy legal and moving only after a change."""
        assert not got["adopt"] or got["pend"], f"{where}: adopt_o without pend_o"
        assert not got["change"] or got["adopt"], f"{where}: change_o without adopt_o"
        bus = got["bus"]
        assert 4 <= bus.width <= 16 and bus.pat_len <= 4 and bus.rec_lines != 3, (
            f"{where}: active copy not clamped: width {bus.width}, pat_len {bus.pat_len}, "
            f"rec_lines {bus.rec_lines}")
        if self.last is not None and not self.last["change"]:
            assert bus.key() == self.last["bus"].key(), (
                f"{where}: bus_cfg_o moved without a change: {diff_bus(bus, self.last['bus'])}")

    async def step(self, apply=0, bus=None, glb=None, idle=None, label=""):
        """One cycle; cfg_i is random when not given (without an apply it
        must not matter), idle_i random when not given."""
        rng = self.rng
        bus = random_bus(rng) if bus is None else bus
        glb = random_glb(rng) if glb is None else glb
        idle = rng.getrandbits(1) if idle is None else idle
        self.drive(bus, glb, apply, idle)
        await ReadOnly()
        got = self.outputs()
        comb = self.model.comb(idle)
        want = {"pend": self.model.pend, "adopt": comb["adopt"], "change": comb["change"],
                "bus": self.model.active, "glb": self.model.pending_glb}
        where = f"cycle {self.cycle} ({label})"
        for name in ("pend", "adopt", "change"):
            assert got[name] == want[name], f"{where}: {name}_o {got[name]}, model {want[name]}"
        assert got["bus"].key() == want["bus"].key(), (
            f"{where}: bus_cfg_o differs: {diff_bus(got['bus'], want['bus'])}")
        assert got["glb"] == want["glb"], f"{where}: glb_cfg_o {got['glb']}, model {want['glb']}"
        self.check_rules(got, where)
        self.model.update(comb, (bus, glb) if apply else None)
        for name in ("adopt", "change"):
            self.counts[name] += want[name]
        self.counts["same"] += want["adopt"] & (1 - want["change"])
        self.counts["same_busy"] += want["adopt"] & (1 - want["change"]) & (1 - idle)
        self.counts["apply_in_adopt"] += apply & want["adopt"]
        self.counts["apply"] += apply
        self.last = got
        self.cycle += 1
        await FallingEdge(self.dut.clk_i)
        return got

    async def in_reset(self, cycles):
        """rst_ni low (asserted after a falling edge) with random inputs, an
        apply included: the reset values of spec 2.1 and doc/spec.rst 2.2."""
        rng = self.rng
        self.dut.rst_ni.value = 0
        for n in range(cycles):
            self.drive(random_bus(rng), random_glb(rng), int(n == 0 or rng.random() < 0.5),
                       rng.getrandbits(1))
            await ReadOnly()
            got = self.outputs()
            where = f"cycle {self.cycle} (in reset)"
            for name in ("pend", "adopt", "change"):
                assert got[name] == 0, f"{where}: {name}_o {got[name]}"
            assert got["bus"].key() == BUS_RESET.key(), (
                f"{where}: bus_cfg_o {diff_bus(got['bus'], BUS_RESET)}")
            assert got["glb"] == GLB_RESET, f"{where}: glb_cfg_o {got['glb']}"
            self.cycle += 1
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.model.reset()
        self.last = None
        self.counts["reset"] += 1


def differing_bus(rng, active):
    """A raw bus part whose clamped copy differs from ``active``."""
    while True:
        bus = random_bus(rng)
        if clamp(bus).key() != active.key():
            return bus


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_reset_values(dut):
    """In reset: pend, adopt and change 0, bus_cfg_o the spec's reset column,
    glb_cfg_o the global reset values; after reset cfg_i and idle_i without
    an apply change nothing; reset in operation with an apply pending."""
    bench = Bench(dut, "spi-cfg-shadow-reset")
    await bench.start()
    for _ in range(20):
        got = await bench.step(label="no apply")
        assert got["bus"].key() == BUS_RESET.key() and got["glb"] == GLB_RESET
        assert got["pend"] == 0
    bus = differing_bus(bench.rng, clamp(BUS_RESET))
    await bench.step(1, bus, idle=0, label="apply")
    await bench.step(idle=0, label="pending")
    assert bench.model.pend == 1
    await bench.in_reset(2)
    got = await bench.step(idle=1, label="after reset")
    assert got["pend"] == 0 and got["bus"].key() == BUS_RESET.key()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_apply_adopt(dut):
    """An apply in cycle a: pend_o and the new glb_cfg_o from a + 1; a busy
    decoder (idle_i 0) keeps the old bus part until its first idle cycle b,
    which adopts and changes, the new part showing from b + 1; an idle
    decoder adopts in a + 1 and runs on the new part from a + 2. Cover
    points: cp_cfg_apply_in_transfer."""
    bench = Bench(dut, "spi-cfg-shadow-apply-adopt")
    await bench.start()
    rng = bench.rng
    for busy in (8, 0, 3, 1, 20):
        old = bench.model.active.copy()
        bus, glb = differing_bus(rng, old), random_glb(rng)
        await bench.step(1, bus, glb, idle=int(busy == 0), label="apply a")
        for n in range(busy):
            got = await bench.step(idle=0, label="busy")
            assert got["pend"] == 1 and got["adopt"] == 0 and got["change"] == 0
            assert got["bus"].key() == old.key() and got["glb"] == glb
        got = await bench.step(idle=1, label="idle point")
        assert got["pend"] == 1 and got["adopt"] == 1 and got["change"] == 1
        assert got["bus"].key() == old.key() and got["glb"] == glb
        got = await bench.step(idle=0, label="after adoption")
        assert got["pend"] == 0 and got["adopt"] == 0
        assert got["bus"].key() == clamp(bus).key(), diff_bus(got["bus"], clamp(bus))
        for _ in range(3):
            got = await bench.step(label="settled")
            assert got["pend"] == 0 and got["bus"].key() == clamp(bus).key()
    await bench.step(1, differing_bus(rng, bench.model.active), idle=0, label="apply")
    await bench.step(idle=0, label="pending")
    await bench.in_reset(1)
    for _ in range(4):
        await bench.step(label="after reset")
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_cfg_apply_in_transfer")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_latest_apply_wins(dut):
    """Several applies before an adoption: the last one is adopted, the
    earlier ones never show; glb_cfg_o follows each apply at once."""
    bench = Bench(dut, "spi-cfg-shadow-latest")
    await bench.start()
    rng = bench.rng
    for count in (2, 3, 5):
        old = bench.model.active.copy()
        applied = []
        for _ in range(count):
            bus, glb = differing_bus(rng, old), random_glb(rng)
            applied.append((bus, glb))
            await bench.step(1, bus, glb, idle=0, label="apply")
            got = await bench.step(idle=0, label="busy")
            assert got["glb"] == glb and got["bus"].key() == old.key()
        got = await bench.step(idle=1, label="idle point")
        assert got["change"] == 1
        got = await bench.step(idle=0, label="adopted")
        assert got["bus"].key() == clamp(applied[-1][0]).key()
        assert got["glb"] == applied[-1][1]
    await bench.in_reset(2)
    await bench.step(label="after reset")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_apply_in_adoption_cycle(dut):
    """An apply in the cycle that adopts: the active copy loads the older
    pending part, the flag stays set and the newer part is adopted at the
    next idle point (or at once if it equals the active copy)."""
    bench = Bench(dut, "spi-cfg-shadow-apply-in-adopt")
    await bench.start()
    rng = bench.rng
    for _ in range(4):
        old = bench.model.active.copy()
        first = differing_bus(rng, old)
        second = differing_bus(rng, clamp(first))
        await bench.step(1, first, idle=0, label="apply first")
        await bench.step(idle=0, label="busy")
        got = await bench.step(1, second, idle=1, label="apply in adoption")
        assert got["adopt"] == 1 and got["change"] == 1
        got = await bench.step(idle=0, label="first adopted")
        assert got["pend"] == 1 and got["bus"].key() == clamp(first).key()
        got = await bench.step(idle=1, label="second adopted")
        assert got["adopt"] == 1 and got["change"] == 1
        got = await bench.step(idle=0, label="second active")
        assert got["pend"] == 0 and got["bus"].key() == clamp(second).key()
    # an apply in an unchanged adoption keeps the flag too
    same = bench.model.active.copy()
    await bench.step(1, same, idle=0, label="apply same")
    newer = differing_bus(rng, same)
    got = await bench.step(1, newer, idle=0, label="apply in same adoption")
    assert got["adopt"] == 1 and got["change"] == 0
    got = await bench.step(idle=0, label="still pending")
    assert got["pend"] == 1 and got["adopt"] == 0
    await bench.in_reset(2)
    await bench.step(label="after reset")
    assert bench.counts["apply_in_adopt"] >= 5


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_same(dut):
    """An apply whose clamped bus part equals the active copy adopts in the
    next cycle even while busy, with no change; equal after the clamp
    counts (width 0..3 and 4, 17..31 and 16, pat_len 5..7 and 4, rec_lines
    3 and BOTH); a difference in any single bit, also a pattern or mask bit
    above the width, is a change and waits for an idle point. Cover points:
    cp_cfg_apply_same."""
    bench = Bench(dut, "spi-cfg-shadow-same")
    await bench.start()
    rng = bench.rng
    # an active copy at the clamp's edges: width 4 or 16, pat_len 4, BOTH
    for width_edge in (4, 16):
        base = random_bus(rng)
        base.width, base.pat_len, base.rec_lines = width_edge, 4, 0
        await bench.step(1, base, idle=1, label="apply base")
        await bench.step(idle=1, label="adopt base")
        await bench.step(idle=0, label="base active")
        assert bench.model.active.key() == clamp(base).key()
        raws = list(range(0, 4)) if width_edge == 4 else list(range(17, 32))
        for width in raws + [width_edge]:
            for pat_len in (4, 5, 6, 7):
                for rec_lines in (0, 3):
                    raw = base.copy()
                    raw.width, raw.pat_len, raw.rec_lines = width, pat_len, rec_lines
                    glb = random_glb(rng)
                    await bench.step(1, raw, glb, idle=0, label="apply same after clamp")
                    got = await bench.step(idle=0, label="busy")
                    assert got["adopt"] == 1 and got["change"] == 0, (width, pat_len, rec_lines)
                    assert got["glb"] == glb
        # one bit different: never same
        for field_name in ("enable", "mode", "cs_pol", "lsb_first", "width", "filter_len",
                           "rec_lines", "pat_len", "pat_mosi", "mask_mosi", "pat_miso",
                           "mask_miso", "trig_partial_en", "trig_word_n"):
            raw = base.copy()
            value = getattr(raw, field_name)
            if isinstance(value, list):
                # bit 15: above the width for width 4, inside it for 16
                value[rng.randrange(4)] ^= 1 << 15
            elif field_name == "width":
                raw.width = 8
            elif field_name == "pat_len":
                raw.pat_len = 3
            elif field_name == "rec_lines":
                raw.rec_lines = 1
            else:
                setattr(raw, field_name, value ^ 1)
            await bench.step(1, raw, idle=0, label=f"apply {field_name} differing")
            for _ in range(3):
                got = await bench.step(idle=0, label="busy")
                assert got["pend"] == 1 and got["adopt"] == 0, field_name
            got = await bench.step(idle=1, label="idle point")
            assert got["change"] == 1
            # back to the base copy, at an idle point
            await bench.step(1, base, idle=1, label="apply base")
            await bench.step(idle=1, label="adopt base")
    # same at an idle point: adopt, no change
    await bench.step(1, bench.model.active.copy(), idle=1, label="apply same")
    got = await bench.step(idle=1, label="idle")
    assert got["adopt"] == 1 and got["change"] == 0
    await bench.in_reset(2)
    await bench.step(label="after reset")
    assert bench.counts["same_busy"] >= 100
    dut._log.info("counts %s", dict(bench.counts))
    dut._log.info("cover: cp_cfg_apply_same")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_clamp(dut):
    """Every width 0..31, pat_len 0..7 and rec_lines 0..3 adopted at an idle
    point: width into 4..16, pat_len 5..7 to 4, rec_lines 3 to BOTH, every
    other field copied as it is (pattern and mask bits above the width
    included). Cover points: cp_width_4_16 (clamp), cp_rec_lines (code 3)."""
    bench = Bench(dut, "spi-cfg-shadow-clamp")
    await bench.start()
    rng = bench.rng
    cases = [(w, rng.randrange(8), rng.randrange(4)) for w in range(32)]
    cases += [(rng.randrange(32), p, rng.randrange(4)) for p in range(8)]
    cases += [(rng.randrange(32), rng.randrange(8), r) for r in range(4)]
    for n, (width, pat_len, rec_lines) in enumerate(cases):
        raw = random_bus(rng)
        raw.width, raw.pat_len, raw.rec_lines = width, pat_len, rec_lines
        await bench.step(1, raw, idle=rng.getrandbits(1), label="apply")
        await bench.step(idle=1, label="idle point")
        got = await bench.step(idle=0, label="adopted")
        want = spec_clamp_fields(raw)
        for name, value in want.items():
            assert getattr(got["bus"], name) == value, (
                f"raw {name} {getattr(raw, name)}: {getattr(got['bus'], name)}, spec {value}")
        for name in ("enable", "mode", "cs_pol", "lsb_first", "filter_len", "pat_mosi",
                     "mask_mosi", "pat_miso", "mask_miso", "trig_partial_en", "trig_word_n"):
            assert getattr(got["bus"], name) == getattr(raw, name), name
        if n == len(cases) // 2:
            await bench.in_reset(2)
    dut._log.info("%d clamp cases", len(cases))
    dut._log.info("cover: cp_width_4_16 (clamp), cp_rec_lines (code 3)")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_random(dut):
    """Random applies from a small pool of bus parts (so that unchanged and
    clamp-equal applies are frequent), random cfg_i without an apply, idle_i
    random in phases from mostly busy to mostly idle, resets in operation."""
    bench = Bench(dut, "spi-cfg-shadow-random")
    await bench.start()
    rng = bench.rng
    pool = [random_bus(rng) for _ in range(4)]
    for bus in list(pool):
        twin = bus.copy()
        twin.width = rng.choice([0, 1, 2, 3]) if clamp(bus).width == 4 else \
            rng.randrange(17, 32) if clamp(bus).width == 16 else twin.width
        twin.rec_lines = 3 if clamp(bus).rec_lines == 0 else twin.rec_lines
        pool.append(twin)
    for phase, p_idle in enumerate((0.05, 0.3, 0.7, 0.95, 0.5)):
        for n in range(800):
            apply = int(rng.random() < 0.12)
            bus = rng.choice(pool) if apply else None
            await bench.step(apply, bus, idle=int(rng.random() < p_idle), label=f"phase {phase}")
        if phase in (1, 3):
            await bench.in_reset(rng.randint(1, 3))
    c = bench.counts
    assert c["change"] > 20 and c["same_busy"] > 20 and c["apply_in_adopt"] > 5, dict(c)
    dut._log.info("%d cycles, counts %s", bench.cycle, dict(c))
