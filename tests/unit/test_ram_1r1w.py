"""Unit test of ot_ram_1r1w against a Python array (spec 7.1, 12): write and
read, registered read held while rd_en_i is low, read-during-write of the same
address returning the old entry, random traffic."""
BUILD = {
    "toplevel": "ot_ram_1r1w",
    "sources": ["rtl/common/ot_ram_1r1w.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "d16_w9", "parameters": {"DEPTH": 16, "WIDTH": 9}},
    ],
    "timeout_s": 180,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
DEPTH = PARAMS.get("DEPTH", 64)
WIDTH = PARAMS.get("WIDTH", 64)
ADDR_W = (DEPTH - 1).bit_length()


class RamRef:
    """Array plus read register; None marks contents the test never defined."""

    def __init__(self):
        self.mem = [None] * DEPTH
        self.rd_data = None

    def step(self, wr_en, wr_addr, wr_data, rd_en, rd_addr):
        out = self.rd_data
        if rd_en:
            # The read samples the array before this cycle's write lands.
            self.rd_data = self.mem[rd_addr]
        if wr_en:
            self.mem[wr_addr] = wr_data
        return out


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.ref = RamRef()
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.wr_en_i.value = 0
        dut.wr_addr_i.value = 0
        dut.wr_data_i.value = 0
        dut.rd_en_i.value = 0
        dut.rd_addr_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def tick(self, wr_en=0, wr_addr=0, wr_data=0, rd_en=0, rd_addr=0):
        """One cycle: drive at the falling edge, compare rd_data_o, wait for the next one."""
        dut = self.dut
        dut.wr_en_i.value = wr_en
        dut.wr_addr_i.value = wr_addr
        dut.wr_data_i.value = wr_data
        dut.rd_en_i.value = rd_en
        dut.rd_addr_i.value = rd_addr
        await ReadOnly()
        expected = self.ref.step(wr_en, wr_addr, wr_data, rd_en, rd_addr)
        actual = read_int(dut.rd_data_o)
        if expected is not None:
            assert actual == expected, \
                f"cycle {self.cycle}: rd_data_o {actual:#x}, expected {expected:#x}"
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return actual


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def write_then_read(dut):
    """Every address written then read back; data appears the cycle after rd_en_i and holds.
    Cover points: none."""
    rng = random.Random("ram-1r1w-write-then-read")
    bench = Bench(dut)
    await bench.start()
    for address in range(DEPTH):
        await bench.tick(wr_en=1, wr_addr=address, wr_data=rng.getrandbits(WIDTH))
    for address in rng.sample(range(DEPTH), DEPTH):
        await bench.tick(rd_en=1, rd_addr=address)
        # Held while rd_en_i is low, whatever rd_addr_i and the write port do.
        for _ in range(3):
            await bench.tick(rd_addr=rng.randrange(DEPTH), wr_en=0)
    await bench.tick(rd_en=1, rd_addr=5 % DEPTH)
    # A later write to the address just read must not reach the held output.
    await bench.tick(wr_en=1, wr_addr=5 % DEPTH, wr_data=rng.getrandbits(WIDTH))
    await bench.tick()
    await bench.tick()
    assert bench.ref.rd_data is not None


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def read_during_write_same_address(dut):
    """A read of the address being written returns the old entry, the next read the new one.
    Cover points: none."""
    rng = random.Random("ram-1r1w-read-during-write")
    bench = Bench(dut)
    await bench.start()
    for address in (0, DEPTH - 1, DEPTH // 2):
        old = rng.getrandbits(WIDTH)
        new = old ^ ((1 << WIDTH) - 1)
        await bench.tick(wr_en=1, wr_addr=address, wr_data=old)
        await bench.tick(wr_en=1, wr_addr=address, wr_data=new, rd_en=1, rd_addr=address)
        seen = await bench.tick(rd_en=1, rd_addr=address)
        assert seen == old, f"read-during-write at {address}: {seen:#x}, old entry {old:#x}"
        seen = await bench.tick()
        assert seen == new, f"read after write at {address}: {seen:#x}, new entry {new:#x}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def random_traffic(dut):
    """Random writes and reads, often colliding on one address, against the array.
    Cover points: none."""
    rng = random.Random("ram-1r1w-random-traffic")
    bench = Bench(dut)
    await bench.start()
    for address in range(DEPTH):
        await bench.tick(wr_en=1, wr_addr=address, wr_data=rng.getrandbits(WIDTH))
    for _ in range(12000):
        wr_addr = rng.randrange(DEPTH)
        rd_addr = wr_addr if rng.random() < 0.2 else rng.randrange(DEPTH)
        await bench.tick(wr_en=int(rng.random() < 0.6), wr_addr=wr_addr,
                         wr_data=rng.getrandbits(WIDTH),
                         rd_en=int(rng.random() < 0.5), rd_addr=rd_addr)
