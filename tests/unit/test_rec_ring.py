"""Unit test of ot_rec_ring against RingModel (spec 7.1, 8, 12, 13): retention,
pointer wrap at the trigger instant, full-buffer drop and lost_count, discard,
registered read, commit, clear, the FLUSH rule for captured frames, the
stored/stored_trig/dropped_trig flags, reset in operation, random traffic."""
BUILD = {
    "toplevel": "ot_rec_ring",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_ram_1r1w.sv", "rtl/common/ot_rec_ring.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "pd4", "parameters": {"PRE_DEPTH": 4}},
        {"name": "pd1", "parameters": {"PRE_DEPTH": 1}},
    ],
    "timeout_s": 240,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.capture_model import RingModel, retained
from model.ot_types import Record

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
PRE_DEPTH = PARAMS.get("PRE_DEPTH", 32)
DEPTH = 2 * PRE_DEPTH
INPUTS = ("clear", "store", "pretrig", "pre_depth", "push", "push_rec", "rd_en",
          "commit", "commit_len", "push_capt", "flush_capt")
OUTPUTS = ("avail", "held", "empty", "ovf", "stored", "stored_trig", "dropped_trig")
# Records as the packer makes them: lost, lost_count and reserved bits 0.
PACKER_BITS = (1 << 56) - 1 | (1 << 57)


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Bench:
    """Drives the ports at the falling edge, compares with RingModel every cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.model = RingModel(PRE_DEPTH)
        self.cycle = 0
        self.read_back = []   # rd_data_o in each cycle after rd_en_i
        self.pre_depth = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in INPUTS:
            getattr(dut, name + "_i").value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def record(self):
        return self.rng.getrandbits(64) & PACKER_BITS

    async def tick(self, **inputs):
        dut = self.dut
        values = {name: inputs.get(name, 0) for name in INPUTS}
        values["pre_depth"] = inputs.get("pre_depth", self.pre_depth)
        for name in INPUTS:
            getattr(dut, name + "_i").value = values[name]
        await ReadOnly()
        expected = self.model.step(values)
        where = f"cycle {self.cycle} (inputs {values})"
        for name in OUTPUTS:
            actual = read_int(getattr(dut, name + "_o"))
            assert actual == expected[name], \
                f"{where}: {name}_o {actual}, expected {expected[name]}"
        if expected["rd_fresh"]:
            actual = read_int(dut.rd_data_o)
            assert actual == expected["rd_data"], (
                f"{where}: rd_data_o {Record.unpack(actual)}, "
                f"expected {Record.unpack(expected['rd_data'])}")
            self.read_back.append(actual)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return expected

    async def arm(self, pre_depth):
        """clear_i for one cycle, as the controller's arm_start_o gives it."""
        self.pre_depth = pre_depth
        await self.tick(clear=1)

    async def drain_all(self, commit=True, watchdog=400):
        """Read every available entry back to back, then commit them all."""
        for _ in range(watchdog):
            if self.model.avail_raw() == 0:
                break
            await self.tick(store=1, rd_en=1)
        else:
            raise AssertionError("drain watchdog expired")
        await self.tick(store=1)
        read_not_committed = (self.model.rp - self.model.cp) % self.model.ptr_mod
        if commit and read_not_committed:
            await self.tick(store=1, commit=1, commit_len=read_not_committed)


async def pretrig_fill(bench, pushes, idle_prob=0.3):
    """Push records in PRETRIG, with random idle cycles; returns them in order."""
    pushed = []
    while len(pushed) < pushes:
        if bench.rng.random() < idle_prob:
            await bench.tick(store=1, pretrig=1)
            continue
        record = bench.record()
        await bench.tick(store=1, pretrig=1, push=1, push_rec=record)
        pushed.append(record)
    return pushed


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def pre_trigger_retention(dut):
    """Retention keeps the newest clamped pre_depth records, avail_o is 0 in PRETRIG;
    cover: cp_ring_pre_depth_0_1_32."""
    bench = Bench(dut, random.Random("rec-ring-retention"))
    await bench.start()
    for pre_depth in sorted({0, 1, 2, PRE_DEPTH - 1, PRE_DEPTH, PRE_DEPTH + 1, 40, 63}):
        for pushes in (0, 1, PRE_DEPTH, 3 * DEPTH + 5):
            await bench.arm(pre_depth)
            pushed = await pretrig_fill(bench, pushes)
            held = bench.model.held()
            assert held == min(pushes, pre_depth, PRE_DEPTH)
            # Trigger: pretrig off, then read everything kept.
            bench.read_back = []
            await bench.tick(store=1)
            await bench.drain_all()
            expected = retained(pushed, pre_depth, PRE_DEPTH)
            assert bench.read_back == expected, \
                f"pre_depth {pre_depth}, {pushes} pushes: read {len(bench.read_back)} records, " \
                f"expected the newest {len(expected)}"
            if pre_depth in (0, 1, 32) and pushes > pre_depth:
                dut._log.info("cover: cp_ring_pre_depth_0_1_32 (pre_depth %d)", pre_depth)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def wrap_at_trigger(dut):
    """Buffer pointers at the wrap when pretrig falls with a push in that very cycle;
    cover: cp_ring_wrap_at_trigger."""
    bench = Bench(dut, random.Random("rec-ring-wrap-at-trigger"))
    await bench.start()
    ptr_mod = bench.model.ptr_mod
    for pre_depth in (PRE_DEPTH, max(1, PRE_DEPTH // 2 - 1), 1):
        # wp one short of the address wrap, of the full wrap, and just past them.
        for target_wp in (DEPTH - 1, ptr_mod - 1, DEPTH, 0, DEPTH - 2):
            for last_push_pretrig in (False, True):
                await bench.arm(pre_depth)
                pushes = target_wp if target_wp else ptr_mod
                pushed = await pretrig_fill(bench, pushes, idle_prob=0.0)
                assert bench.model.wp == target_wp % ptr_mod
                expected = retained(pushed, pre_depth, PRE_DEPTH)
                bench.read_back = []
                record = bench.record()
                wp_before = bench.model.wp
                if last_push_pretrig:
                    # Last pre-trigger push, then the first post-trigger cycle without one.
                    await bench.tick(store=1, pretrig=1, push=1, push_rec=record)
                    expected = retained(pushed + [record], pre_depth, PRE_DEPTH)
                    await bench.tick(store=1)
                else:
                    # pretrig falls in the cycle of the push: the record is post-trigger.
                    await bench.tick(store=1, push=1, push_rec=record)
                    expected = expected + [record]
                    if bench.model.wp % DEPTH < wp_before % DEPTH:
                        dut._log.info("cover: cp_ring_wrap_at_trigger (wp %d -> %d, rp %d, cp %d)",
                                      wp_before, bench.model.wp, bench.model.rp, bench.model.cp)
                # More post-trigger pushes interleaved with reads, across the wrap,
                # as many as fit without a drop.
                for _ in range(min(5, DEPTH - bench.model.held())):
                    record = bench.record()
                    await bench.tick(store=1, push=1, push_rec=record, rd_en=1)
                    expected.append(record)
                await bench.drain_all()
                assert bench.read_back == expected, \
                    f"pre_depth {pre_depth}, wp {target_wp}: wrong records after the trigger"
                assert bench.model.held() == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def full_buffer_drop(dut):
    """Drops when held is 2 x PRE_DEPTH, lost and lost_count on the next record, saturation
    at 7, sticky ovf_o cleared by clear_i; dropped_trig_o with the trigger bit of each
    dropped push (and never with a written one); cover: cp_ring_full_drop."""
    bench = Bench(dut, random.Random("rec-ring-full-drop"))
    await bench.start()
    for drops in (1, 2, 6, 7, 8, 12):
        await bench.arm(2)
        await pretrig_fill(bench, 2)
        while bench.model.held() < DEPTH:
            await bench.tick(store=1, push=1, push_rec=bench.record())
        for k in range(drops):
            # Alternate the trigger bit of the dropped records: dropped_trig_o follows it.
            trig = (k + drops) % 2
            rec = bench.record() & ~(1 << 55) | trig << 55
            out = await bench.tick(store=1, push=1, push_rec=rec)
            assert out["stored"] == 0 and out["dropped_trig"] == trig
        assert bench.model.ovf == 1
        # Free a few entries: read and commit them, then the next record carries the count.
        freed = min(4, DEPTH)
        for _ in range(freed):
            await bench.tick(store=1, rd_en=1)
        await bench.tick(store=1, commit=1, commit_len=freed)
        await bench.tick(store=1, push=1, push_rec=bench.record())
        await bench.tick(store=1, push=1, push_rec=bench.record())
        bench.read_back = []
        await bench.drain_all()
        marked = Record.unpack(bench.read_back[DEPTH - freed])
        after = Record.unpack(bench.read_back[DEPTH - freed + 1])
        assert marked.lost == 1 and marked.lost_count == min(drops, 7), marked
        assert after.lost == 0 and after.lost_count == 0, after
        dut._log.info("cover: cp_ring_full_drop (%d drops, lost_count %d)",
                      drops, marked.lost_count)
        # Sticky until the next arm.
        assert bench.model.ovf == 1
        await bench.tick(clear=1)
        assert bench.model.ovf == 0
    # Drops then a clear: the count is gone, the next record is not marked.
    await bench.arm(0)
    await bench.tick(store=1)
    while bench.model.held() < DEPTH:
        await bench.tick(store=1, push=1, push_rec=bench.record())
    await bench.tick(store=1, push=1, push_rec=bench.record())
    await bench.arm(0)
    await bench.tick(store=1, push=1, push_rec=bench.record())
    bench.read_back = []
    await bench.drain_all()
    assert Record.unpack(bench.read_back[0]).lost == 0, "drop count survived clear_i"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def discard_read_commit_clear(dut):
    """store_i low discards, rd_data_o the cycle after rd_en_i, partial commits, clear_i.
    Cover points: none."""
    bench = Bench(dut, random.Random("rec-ring-discard-read-commit"))
    await bench.start()
    await bench.arm(3)
    # Not storing (IDLE, FLUSH, HALTED): pushes vanish, with or without records held.
    for _ in range(5):
        await bench.tick(push=1, push_rec=bench.record())
    assert bench.model.held() == 0
    await pretrig_fill(bench, 3)
    await bench.tick(store=1)
    keep = min(3, PRE_DEPTH)
    post = min(10, DEPTH - keep)
    for _ in range(post):
        await bench.tick(store=1, push=1, push_rec=bench.record())
    for _ in range(4):
        await bench.tick(push=1, push_rec=bench.record())
    total = keep + post
    assert bench.model.held() == total
    # One read, a gap, then back to back with commits of 1 and 0 under way.
    await bench.tick(rd_en=1)
    await bench.tick()
    committed = 0
    for index in range(total - 1):
        commit_len = {0: 1, 1: 0}.get(index)
        await bench.tick(rd_en=1, commit=int(commit_len is not None), commit_len=commit_len or 0)
        committed += commit_len or 0
    await bench.tick()
    await bench.tick(commit=1, commit_len=total - committed)
    assert bench.model.held() == 0 and len(bench.read_back) == total
    # clear_i with records held empties the buffer.
    await bench.arm(3)
    await pretrig_fill(bench, 3)
    await bench.tick(store=1)
    await bench.tick(store=1, push=1, push_rec=bench.record(), rd_en=1)
    await bench.arm(3)
    await bench.tick()
    assert bench.model.held() == 0


class WriterEmulation:
    """Controller and writer behaviour as the buffer sees it, chosen at random."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng

    async def capture(self, label):
        bench, rng = self.bench, self.rng
        await bench.arm(rng.choice([0, 1, 2, PRE_DEPTH // 2, PRE_DEPTH, PRE_DEPTH + 3, 63]))
        push_prob = rng.choice([0.2, 0.5, 0.9, 1.0])
        for _ in range(rng.randrange(0, 3 * DEPTH)):
            await bench.tick(store=1, pretrig=1, push=int(rng.random() < push_prob),
                             push_rec=bench.record())
        # TRIGGERED, then FLUSH or HALTED; the writer reads ahead and commits bursts.
        read_prob = rng.choice([0.05, 0.3, 0.8, 1.0])
        post_cycles = rng.randrange(0, 6 * DEPTH)
        halted = rng.random() < 0.2
        logged = False
        # After a disarm, captured frames still arrive for a while (flush_capt_i);
        # after the count (or a halt) nothing is taken.
        flush_capt_cycles = 0 if halted or rng.random() < 0.3 else rng.randrange(0, DEPTH)
        capt_prob = rng.choice([0.0, 0.5, 1.0])
        for cycle in range(post_cycles + 4 * DEPTH):
            storing = cycle < post_cycles
            if not storing and halted:
                await bench.tick(push=int(rng.random() < push_prob), push_rec=bench.record(),
                                 push_capt=int(rng.random() < capt_prob))
                continue
            flush_capt = int(not storing and cycle < post_cycles + flush_capt_cycles)
            model = bench.model
            rd_en = int(model.avail_raw() > 0 and rng.random() < read_prob)
            uncommitted = (model.rp - model.cp) % model.ptr_mod
            commit = int(uncommitted > 0 and rng.random() < 0.3)
            commit_len = rng.randint(1, uncommitted) if commit else 0
            push = int(rng.random() < push_prob)
            await bench.tick(store=int(storing), push=push,
                             push_rec=bench.record(), rd_en=rd_en, commit=commit,
                             commit_len=commit_len, flush_capt=flush_capt,
                             push_capt=push & int(rng.random() < capt_prob))
            if model.ovf and storing and not logged:
                bench.dut._log.info("cover: cp_ring_full_drop (random capture %s)", label)
                logged = True
            if not storing and not flush_capt and model.held() == 0:
                break
        for _ in range(rng.randrange(0, 5)):
            await bench.tick(push=int(rng.random() < push_prob), push_rec=bench.record())


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def random_against_model(dut):
    """Random captures (retention, drain, drops, flush, halt, re-arm) cycle by cycle
    against RingModel, with resets in operation; cover: cp_ring_full_drop,
    cp_reset_in_operation."""
    rng = random.Random("rec-ring-random-captures")
    bench = Bench(dut, rng)
    await bench.start()
    writer = WriterEmulation(bench, rng)
    # Small buffers get more captures so that every variant runs a similar length.
    captures = 120 * max(1, min(8, 32 // PRE_DEPTH))
    for capture in range(captures):
        await writer.capture(capture)
        if capture % (captures // 3) == captures // 3 - 1:
            # Reset in operation, in the middle of a post-trigger burst of pushes.
            await bench.tick(clear=1)
            await bench.tick(store=1)
            for _ in range(DEPTH // 2):
                await bench.tick(store=1, push=1, push_rec=bench.record(), rd_en=0)
            dut.rst_ni.value = 0
            await Timer(2, unit="ns")
            assert read_int(dut.held_o) == 0 and read_int(dut.avail_o) == 0
            assert read_int(dut.empty_o) == 1 and read_int(dut.ovf_o) == 0
            dut._log.info("cover: cp_reset_in_operation")
            for _ in range(3):
                await FallingEdge(dut.clk_i)
            bench.model.reset()
            dut.rst_ni.value = 1
    dut._log.info("random: %d cycles, %d records read back", bench.cycle, len(bench.read_back))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def flush_capt_rule(dut):
    """FLUSH after a disarm (spec 7.1): with flush_capt_i a push with push_capt_i is
    taken as in TRIGGERED (written, or dropped with a full buffer, lost on the next
    one taken), one without it is discarded; without flush_capt_i (FLUSH after the
    count, IDLE, HALTED) nothing is taken; push_capt_i never matters with store_i.
    stored_o and stored_trig_o say what was written in each cycle, dropped_trig_o the
    trigger bit of a taken push dropped for a full buffer.
    Cover points: cp_ring_flush_capt."""
    bench = Bench(dut, random.Random("rec-ring-flush-capt"))
    await bench.start()
    await bench.arm(1)
    await pretrig_fill(bench, 4)
    out = await bench.tick(store=1, push=1, push_rec=bench.record() | 1 << 55, push_capt=0)
    assert out["stored"] == 1 and out["stored_trig"] == 1
    held = bench.model.held()
    drops = 0
    # FLUSH after a disarm.
    for capt, trig in ((1, 0), (0, 1), (1, 1), (0, 0)):
        rec = bench.record() & ~(1 << 55) | trig << 55
        written = capt and held < DEPTH
        out = await bench.tick(flush_capt=1, push=1, push_rec=rec, push_capt=capt)
        assert out["stored"] == written and out["stored_trig"] == (written & trig)
        held += written
        drops += capt and not written
        assert bench.model.held() == held
    # flush_capt_i without a push, and push_capt_i without flush_capt_i or store_i.
    out = await bench.tick(flush_capt=1, push_capt=1)
    assert out["stored"] == 0
    for _ in range(3):
        out = await bench.tick(push=1, push_rec=bench.record(), push_capt=1)
        assert out["stored"] == 0
    assert bench.model.held() == held
    # Full buffer in FLUSH: captured pushes drop, the next captured one carries lost.
    while bench.model.held() < DEPTH:
        await bench.tick(flush_capt=1, push=1, push_rec=bench.record(), push_capt=1)
        drops = 0
    for trig in (1, 0, 1):
        rec = bench.record() & ~(1 << 55) | trig << 55
        out = await bench.tick(flush_capt=1, push=1, push_rec=rec, push_capt=1)
        assert out["stored"] == 0 and bench.model.ovf == 1 and out["dropped_trig"] == trig
    # Not taken (no push_capt) with the buffer full: discarded, not dropped.
    out = await bench.tick(flush_capt=1, push=1, push_rec=bench.record() | 1 << 55, push_capt=0)
    assert out["stored"] == 0 and out["dropped_trig"] == 0
    for _ in range(2):
        await bench.tick(rd_en=1)
    await bench.tick(commit=1, commit_len=2)
    # A push without capt in FLUSH does not take the lost mark.
    await bench.tick(flush_capt=1, push=1, push_rec=bench.record(), push_capt=0)
    out = await bench.tick(flush_capt=1, push=1, push_rec=bench.record(), push_capt=1)
    assert out["stored"] == 1
    bench.read_back = []
    await bench.drain_all()
    last = Record.unpack(bench.read_back[-1])
    assert last.lost == 1 and last.lost_count == min(drops + 3, 7), last
    dut._log.info("cover: cp_ring_flush_capt")
    # PRETRIG with pre_depth 0 writes nothing: stored_o stays low, and a discard is
    # no drop.
    await bench.arm(0)
    for _ in range(4):
        out = await bench.tick(store=1, pretrig=1, push=1, push_rec=bench.record() | 1 << 55)
        assert out["stored"] == 0 and out["stored_trig"] == 0 and out["dropped_trig"] == 0
