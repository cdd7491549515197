"""Unit test of ot_rec_pack against PackModel (spec 4.4, 6.1, 6.2, 12): round
robin, one grant per cycle, service within N_CH cycles, record fields and the
timestamp correction, push one cycle after the grant, push_capt with the push
(and never in the record), random traffic."""
BUILD = {
    "toplevel": "ot_rec_pack",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/uart/ot_uart_pkg.sv", "rtl/uart/ot_rec_pack.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "n1", "parameters": {"N_CH": 1}},
        {"name": "n3", "parameters": {"N_CH": 3}},
        {"name": "n8", "parameters": {"N_CH": 8}},
    ],
    "timeout_s": 180,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.capture_model import PackModel
from model.ot_types import TS_W, Frame, Record

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
N_CH = PARAMS.get("N_CH", 4)
TS_TOP = (1 << TS_W) - 1


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def pack_frames(frames):
    """frame_t [N_CH-1:0]: element N_CH-1 at the most significant end."""
    value = 0
    for frame in reversed(frames):
        value = (value << Frame.WIDTH) | frame.pack()
    return value


def random_frame(rng):
    return Frame(ts=rng.getrandbits(TS_W), data=rng.getrandbits(9),
                 parity_err=rng.getrandbits(1), framing_err=rng.getrandbits(1),
                 brk=rng.getrandbits(1), trigger=rng.getrandbits(1), gap=rng.getrandbits(1),
                 capt=rng.getrandbits(1))


class Bench:
    """Drives the ports at the falling edge, compares with PackModel every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.model = PackModel(N_CH)
        self.cycle = 0
        self.grants = []      # (cycle, channel) of every grant seen
        self.records = []     # packed records pushed, in push order
        self.push_cycles = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.frame_valid_i.value = 0
        dut.frame_i.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def tick(self, frame_valid, frames):
        dut = self.dut
        dut.frame_valid_i.value = frame_valid
        dut.frame_i.value = pack_frames(frames)
        await ReadOnly()
        expected = self.model.step({"frame_valid": frame_valid, "frame": frames})
        ready = read_int(dut.frame_ready_o)
        push = read_int(dut.push_o)
        where = f"cycle {self.cycle} (valid {frame_valid:#x})"
        assert ready & ~frame_valid == 0, f"{where}: frame_ready_o {ready:#x} without valid"
        assert ready & (ready - 1) == 0, f"{where}: frame_ready_o {ready:#x} grants twice"
        assert ready == expected["frame_ready"], \
            f"{where}: frame_ready_o {ready:#x}, expected {expected['frame_ready']:#x}"
        assert push == expected["push"], f"{where}: push_o {push}, expected {expected['push']}"
        push_capt = read_int(dut.push_capt_o)
        assert push_capt == expected["push_capt"], \
            f"{where}: push_capt_o {push_capt}, expected {expected['push_capt']}"
        if push:
            record = read_int(dut.push_rec_o)
            assert record == expected["push_rec"], (
                f"{where}: push_rec_o {Record.unpack(record)}, "
                f"expected {Record.unpack(expected['push_rec'])}")
            self.records.append(record)
            self.push_cycles.append(self.cycle)
        if ready:
            self.grants.append((self.cycle, ready.bit_length() - 1))
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return ready


class Sources:
    """One receiver per channel: holds its frame on valid until granted."""

    def __init__(self, rng, rate):
        self.rng = rng
        self.rate = rate
        self.frames = [Frame() for _ in range(N_CH)]
        self.valid = 0
        self.since = [0] * N_CH   # cycles each pending request has waited
        self.sent = [[] for _ in range(N_CH)]

    def offer(self):
        for channel in range(N_CH):
            if not (self.valid >> channel) & 1 and self.rng.random() < self.rate:
                self.frames[channel] = random_frame(self.rng)
                self.valid |= 1 << channel
                self.since[channel] = 0

    def taken(self, ready, cycle):
        for channel in range(N_CH):
            if (self.valid >> channel) & 1:
                if (ready >> channel) & 1:
                    self.sent[channel].append(self.frames[channel])
                    self.valid &= ~(1 << channel)
                else:
                    self.since[channel] += 1
                    assert self.since[channel] < N_CH, (
                        f"cycle {cycle}: channel {channel} waited "
                        f"{self.since[channel] + 1} cycles, "
                        f"more than N_CH = {N_CH}")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def round_robin_all_requesting(dut):
    """All channels request every cycle: grants rotate 0, 1, .., N_CH-1, one per cycle.
    Cover points: none."""
    rng = random.Random("rec-pack-round-robin")
    bench = Bench(dut)
    await bench.start()
    frames = [random_frame(rng) for _ in range(N_CH)]
    all_valid = (1 << N_CH) - 1
    for _ in range(6 * N_CH):
        ready = await bench.tick(all_valid, frames)
        granted = ready.bit_length() - 1
        frames[granted] = random_frame(rng)
    order = [channel for _, channel in bench.grants]
    assert order == [i % N_CH for i in range(len(order))], f"grant order {order}"
    assert len(order) == 6 * N_CH, "a cycle without a grant while every channel requested"


async def serve_all(bench, pending, frames):
    """Hold the given requests until each is granted (the receivers' protocol)."""
    for _ in range(N_CH + 1):
        if not pending:
            return
        pending &= ~await bench.tick(pending, frames)
    assert not pending, f"requests {pending:#x} not served within N_CH cycles"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def pointer_moves_past_grant(dut):
    """The pointer moves past the granted channel, not one step per cycle. Cover points: none."""
    bench = Bench(dut)
    await bench.start()
    frames = [Frame(ts=100 + channel, data=channel) for channel in range(N_CH)]
    last = N_CH - 1
    # Only the last channel requests; after idle cycles channel 0 is next in line.
    await serve_all(bench, 1 << last, frames)
    for _ in range(3):
        await bench.tick(0, frames)
    await serve_all(bench, (1 << N_CH) - 1, frames)
    expected = [last] + list(range(N_CH))
    if N_CH >= 3:
        # After a grant to channel 1, channel 2 goes before channel 0.
        await serve_all(bench, 1 << 1, frames)
        await bench.tick(0, frames)
        await serve_all(bench, (1 << 0) | (1 << 2), frames)
        expected += [1, 2, 0]
    await bench.tick(0, frames)
    assert [channel for _, channel in bench.grants] == expected, \
        f"grants {[channel for _, channel in bench.grants]}, expected {expected}"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def record_fields_and_timestamp(dut):
    """Every field lands in its record position; ts - 2 modulo 2^40, wrapping below 0.
    Cover points: none."""
    bench = Bench(dut)
    await bench.start()
    cases = [Frame(ts=0, data=0x1FF, parity_err=1), Frame(ts=1, framing_err=1),
             Frame(ts=2, brk=1), Frame(ts=3, trigger=1, data=0x155),
             Frame(ts=TS_TOP, gap=1, data=0x0AA), Frame(ts=1 << 39, data=1),
             Frame(ts=77, data=0x1FF, capt=1, trigger=1), Frame(ts=78, capt=1)]
    for channel in range(N_CH):
        for case in cases:
            frames = [Frame() for _ in range(N_CH)]
            frames[channel] = case
            await bench.tick(1 << channel, frames)
            # Push one cycle after the grant, nothing the cycle after that.
            await bench.tick(0, frames)
            await bench.tick(0, frames)
    assert len(bench.records) == N_CH * len(cases)
    for index, record in enumerate(bench.records):
        unpacked = Record.unpack(record)
        assert unpacked.lost == 0 and unpacked.lost_count == 0 and unpacked.reserved == 0
        assert unpacked.channel == index // len(cases)
    wrapped = [Record.unpack(r).ts for r in bench.records[:2]]
    assert wrapped == [TS_TOP - 1, TS_TOP], f"wrap below 0 gave {wrapped}"
    dut._log.info("timestamps 0 and 1 corrected to %#x and %#x", *wrapped)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def push_one_cycle_after_grant(dut):
    """push_o follows each grant by exactly one cycle, including grants on consecutive cycles.
    Cover points: none."""
    rng = random.Random("rec-pack-push-timing")
    bench = Bench(dut)
    await bench.start()
    sources = Sources(rng, 0.5)
    for _ in range(300):
        sources.offer()
        ready = await bench.tick(sources.valid, sources.frames)
        sources.taken(ready, bench.cycle - 1)
    await serve_all(bench, sources.valid, sources.frames)
    await bench.tick(0, sources.frames)
    assert [cycle + 1 for cycle, _ in bench.grants] == bench.push_cycles, \
        "push_o not exactly one cycle after each grant"
    back_to_back = sum(1 for a, b in zip(bench.push_cycles, bench.push_cycles[1:]) if b == a + 1)
    assert back_to_back > 10, "too few pushes on consecutive cycles to be a check"


async def reset_in_operation(dut, bench, sources):
    """Reset asserted mid-cycle: outputs clear at once; the receivers reset too."""
    dut.rst_ni.value = 0
    dut.frame_valid_i.value = 0
    await Timer(2, unit="ns")
    assert read_int(dut.push_o) == 0 and read_int(dut.frame_ready_o) == 0, \
        "outputs not reset asynchronously"
    dut._log.info("cover: cp_reset_in_operation")
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    bench.model.reset()
    sources.valid = 0
    dut.rst_ni.value = 1


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def random_traffic(dut):
    """Random request patterns, frames held until ready, light to saturating load, with
    resets in operation between and inside phases; cover: cp_reset_in_operation."""
    bench = Bench(dut)
    await bench.start()
    for seed, rate in (("rec-pack-random-light", 0.1), ("rec-pack-random-heavy", 0.6),
                       ("rec-pack-random-saturated", 1.0)):
        rng = random.Random(seed)
        sources = Sources(rng, rate)
        await reset_in_operation(dut, bench, sources)
        grants_before = len(bench.grants)
        for cycle in range(4000):
            if cycle == 2100:
                await reset_in_operation(dut, bench, sources)
            sources.offer()
            ready = await bench.tick(sources.valid, sources.frames)
            sources.taken(ready, bench.cycle - 1)
        dut._log.info("%s: %d grants", seed, len(bench.grants) - grants_before)
        assert len(bench.grants) > grants_before
