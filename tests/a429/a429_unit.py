"""Per-cycle drive-and-compare loop of the odeon_a429 unit tests: inputs
after each falling edge, outputs read before the next rising edge (ReadOnly)
and compared with the unit's model, which steps with the same inputs."""
import random

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from model.a429_model import NULL


class UnitBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.log = dut._log
        self.covers = set()

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    async def start(self, drive_idle):
        dut = self.dut
        dut.rst_ni.value = 0
        drive_idle()
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.cycle = 0

    async def reset(self, drive_idle, at_ps=7000, cycles=3):
        """Reset in operation: asserted between edges, released on a falling edge."""
        dut = self.dut
        await Timer(at_ps, unit="ps")
        dut.rst_ni.value = 0
        drive_idle()
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.cycle = 0

    async def cycle_end(self):
        """After the inputs of this cycle are driven: outputs settle."""
        await ReadOnly()

    async def next_cycle(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1


def word_rx_idle(dut):
    """The drive of oa_word_rx's inputs at rest, for its unit tests' resets:
    NULL, settings 0 (disabled), no strobe, time base 0."""
    def drive():
        dut.sym_i.value = NULL
        dut.cfg_i.value = 0
        for name in ("change_i", "pat_hit_i", "arm_start_i", "capture_i", "fire_i", "ready_i"):
            getattr(dut, name).value = 0
        dut.ts_i.value = 0
    return drive
