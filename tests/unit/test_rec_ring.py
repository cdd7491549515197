"""Unit test of ot_rec_ring against RingModel (spec 7.1, 7.5, 8, 12, 13): retention,
pointer wrap at the trigger instant, full-buffer drop and lost_count, discard,
registered read, commit, clear, the FLUSH rule for captured frames, the
stored/stored_trig/dropped_trig flags, reset in operation, random traffic; and
items of several records (ITEM_MAX 2 and 4): whole-item retention and drops,
the head's decision for its item, avail over complete items, clear and state
changes in mid-item, random item traffic; and a DEPTH above 2 x PRE_DEPTH (the
capture path's sizing for many lanes, spec 7.1), with and without items."""
BUILD = {
    "toplevel": "ot_rec_ring",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_ram_1r1w.sv", "rtl/common/ot_rec_ring.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "pd4", "parameters": {"PRE_DEPTH": 4}},
        {"name": "pd1", "parameters": {"PRE_DEPTH": 1}},
        {"name": "im4", "parameters": {"ITEM_MAX": 4}},
        {"name": "im4_pd4", "parameters": {"PRE_DEPTH": 4, "ITEM_MAX": 4}},
        {"name": "im2_pd4", "parameters": {"PRE_DEPTH": 4, "ITEM_MAX": 2}},
        {"name": "im2_pd2", "parameters": {"PRE_DEPTH": 2, "ITEM_MAX": 2}},
        {"name": "pd1_d16", "parameters": {"PRE_DEPTH": 1, "DEPTH": 16}},
        {"name": "im2_pd2_d16", "parameters": {"PRE_DEPTH": 2, "ITEM_MAX": 2, "DEPTH": 16}},
    ],
    "timeout_s": 300,
}

import ast
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.capture_model import RingModel, retained, retained_items, split_items
from model.ot_types import Record

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
PRE_DEPTH = PARAMS.get("PRE_DEPTH", 32)
ITEM_MAX = PARAMS.get("ITEM_MAX", 1)
DEPTH = PARAMS.get("DEPTH", 2 * PRE_DEPTH)
INPUTS = ("clear", "store", "pretrig", "pre_depth", "push", "push_rec", "push_len", "rd_en",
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
        self.model = RingModel(PRE_DEPTH, item_max=ITEM_MAX, depth=DEPTH)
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
        # Every record is an item of one unless a case pushes longer items.
        values["push_len"] = inputs.get("push_len", 1)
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
    """Drops when held is DEPTH, lost and lost_count on the next record, saturation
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


# ------------------------------------------------------------------ items
# An item's records as a front end makes them (spec 7.5): block bits random,
# lost and lost_count 0 (the buffer fills them in), trigger only on the head,
# item_cont (bit 63) on every record but the last.
ITEM_CONT = 1 << 63
TRIGGER = 1 << 55
ITEM_BITS = ((1 << 55) - 1) | (1 << 57) | (3 << 61)
LOST_FIELDS = (1 << 56) | (7 << 58)


def item_records(rng, length, trig=0):
    records = []
    for index in range(length):
        record = rng.getrandbits(64) & ITEM_BITS
        if index == 0 and trig:
            record |= TRIGGER
        if index < length - 1:
            record |= ITEM_CONT
        records.append(record)
    return records


def is_head(records, index):
    """Whether records[index] starts an item of the pushed sequence."""
    return index == 0 or not records[index - 1] & ITEM_CONT


class ItemSource:
    """A front end pushing items of random length 1..ITEM_MAX: its records in
    consecutive cycles, head first with push_len; push_len on the other records
    and every field without a push are random (ignored by the buffer)."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.rest = []
        self.pushed = []      # every record pushed, in order
        self.index_of = {}    # record -> its index in pushed
        self.heads = set()    # indices in pushed of the heads

    def busy(self):
        return bool(self.rest)

    def next(self, start_prob=1.0, trig_prob=0.0, length=None):
        rng = self.rng
        if self.rest:
            record = self.rest.pop(0)
            fields = {"push": 1, "push_rec": record, "push_len": rng.randrange(8)}
        elif rng.random() < start_prob:
            length = length or rng.randint(1, ITEM_MAX)
            records = item_records(rng, length, int(rng.random() < trig_prob))
            self.rest = records[1:]
            fields = {"push": 1, "push_rec": records[0], "push_len": length}
            self.heads.add(len(self.pushed))
        else:
            return {"push": 0, "push_rec": rng.getrandbits(64), "push_len": rng.randrange(8)}
        self.index_of[fields["push_rec"]] = len(self.pushed)
        self.pushed.append(fields["push_rec"])
        return fields

    def reset(self):
        self.rest = []


async def push_item(bench, records, levels):
    """Push one item in consecutive cycles; levels: one dict of the other inputs
    for every record, or a list with one per record. Returns each cycle's outputs."""
    outs = []
    for index, record in enumerate(records):
        cycle_levels = levels[index] if isinstance(levels, list) else levels
        push_len = len(records) if index == 0 else bench.rng.randrange(8)
        outs.append(await bench.tick(push=1, push_rec=record, push_len=push_len,
                                     **cycle_levels))
        if index:
            assert outs[-1]["stored"] == 0 and outs[-1]["dropped_trig"] == 0, \
                f"cycle {bench.cycle - 1}: stored or dropped_trig on a record that is no head"
    return outs


async def set_held(bench, target):
    """After the trigger: fill with one-record items or read and commit until
    held is target."""
    model = bench.model
    for _ in range(8 * DEPTH):
        held = model.held()
        if held < target:
            await bench.tick(store=1, push=1, push_rec=bench.rng.getrandbits(64) & ITEM_BITS)
        elif held > target:
            if model.avail_raw():
                await bench.tick(store=1, rd_en=1)
            else:
                await bench.tick(store=1, commit=1,
                                 commit_len=min(held - target, (model.rp - model.cp) % model.ptr_mod))
        else:
            return
    raise AssertionError(f"held stuck at {bench.model.held()}, target {target}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def items_pretrig_retention(dut):
    """PRETRIG keeps the newest whole items, at most max(pre_depth, ITEM_MAX) records
    held, the kept region starting at a head; the writer sees avail 0; items of random
    length 1..ITEM_MAX with idle cycles between them; then the trigger and a drain read
    back exactly retained_items (spec 7.5). Cover points: none."""
    bench = Bench(dut, random.Random("rec-ring-items-retention"))
    await bench.start()
    source = ItemSource(bench, bench.rng)
    for pre_depth in sorted({0, 1, 2, 3, ITEM_MAX, PRE_DEPTH - 1, PRE_DEPTH, 40}):
        keep = min(pre_depth, PRE_DEPTH)
        for items in (0, 1, 3, 2 * DEPTH):
            await bench.arm(pre_depth)
            source.pushed = []
            done = 0
            while done < items or source.busy():
                fields = source.next(start_prob=0.0 if done >= items else 0.7)
                if fields["push"] and not source.busy():
                    done += 1
                out = await bench.tick(store=1, pretrig=1, **fields)
                assert out["avail"] == 0
                held = bench.model.held()
                assert held <= (max(keep, ITEM_MAX) if keep else 0), \
                    f"pre_depth {pre_depth}: {held} records held before the trigger"
            bench.read_back = []
            await bench.tick(store=1)
            await bench.drain_all()
            expected = retained_items(source.pushed, pre_depth, PRE_DEPTH, ITEM_MAX)
            assert bench.read_back == expected, (
                f"pre_depth {pre_depth}, {items} items: read {len(bench.read_back)} records, "
                f"expected the newest whole items, {len(expected)} records")
            if bench.read_back:
                first = len(source.pushed) - len(bench.read_back)
                assert is_head(source.pushed, first), "retained region starts inside an item"
                assert not bench.read_back[-1] & ITEM_CONT


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def items_trigger_mid_item(dut):
    """The trigger (pretrig falling) at every record of an item whose head was written in
    PRETRIG: the rest is written, with no pre-trigger discard before it; avail counts only
    the complete items before it until its last record is in; reads of those meanwhile.
    Cover points: none."""
    bench = Bench(dut, random.Random("rec-ring-items-trigger-mid"))
    await bench.start()
    rng = bench.rng
    for pre_depth in sorted({1, ITEM_MAX, PRE_DEPTH}):
        for length in range(1, ITEM_MAX + 1):
            for cut in range(1, length + 1):
                await bench.arm(pre_depth)
                source = ItemSource(bench, rng)
                for _ in range(rng.randrange(0, 3 * pre_depth + 2)):
                    await bench.tick(store=1, pretrig=1, **source.next())
                while source.busy():
                    await bench.tick(store=1, pretrig=1, **source.next())
                records = item_records(rng, length, trig=1)
                levels = [dict(store=1, pretrig=int(k < cut)) for k in range(length)]
                bench.read_back = []
                complete = None
                for k in range(length):
                    model = bench.model
                    if k == cut:
                        complete = model.avail_raw()
                    if k >= cut and model.avail_raw() and rng.random() < 0.5:
                        levels[k]["rd_en"] = 1
                    out = await bench.tick(push=1, push_rec=records[k],
                                           push_len=length if k == 0 else rng.randrange(8),
                                           **levels[k])
                    if k >= cut:
                        # Only complete items are offered: never the cut one.
                        assert out["avail"] == complete, \
                            f"avail {out['avail']}: the item being written counted or a record lost"
                        complete -= levels[k].get("rd_en", 0)
                source.pushed += records
                await bench.drain_all()
                pre_count = len(source.pushed) - (length - cut)
                expected = retained_items(source.pushed, pre_depth, PRE_DEPTH, ITEM_MAX, pre_count)
                assert bench.read_back == expected, (
                    f"pre_depth {pre_depth}, item of {length} cut at {cut}: read "
                    f"{len(bench.read_back)} records, expected {len(expected)}")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def items_full_drop(dut):
    """After the trigger a head is written when held + push_len <= DEPTH, else
    its whole item is dropped: dropped_trig_o with the head's trigger bit, the drop
    count counts items (saturating at 7), ovf_o; the next written head carries lost and
    lost_count, its other records neither; the boundary held = DEPTH - push_len
    for every length. Cover points: cp_ring_full_drop."""
    bench = Bench(dut, random.Random("rec-ring-items-full-drop"))
    await bench.start()
    rng = bench.rng
    for length in range(1, ITEM_MAX + 1):
        await bench.arm(1)
        await bench.tick(store=1)
        # One short of room: dropped, whole, with the trigger bit on dropped_trig_o.
        await set_held(bench, DEPTH - length + 1)
        held = bench.model.held()
        outs = await push_item(bench, item_records(rng, length, trig=1), dict(store=1))
        assert outs[0]["stored"] == 0 and outs[0]["dropped_trig"] == 1
        assert bench.model.held() == held and bench.model.ovf == 1
        # Exactly room: written whole, the head with lost and lost_count 1.
        await set_held(bench, DEPTH - length)
        records = item_records(rng, length)
        outs = await push_item(bench, records, dict(store=1))
        assert outs[0]["stored"] == 1 and bench.model.held() == DEPTH
        bench.read_back = []
        await bench.drain_all()
        got = bench.read_back[-length:]
        head = Record.unpack(got[0])
        assert head.lost == 1 and head.lost_count == 1, f"item of {length}: head {head}"
        for record in got[1:]:
            assert not record & LOST_FIELDS, "lost fields on a record that is no head"
        assert [r & ~LOST_FIELDS for r in got] == records
    # Many items dropped: the count counts items, not records.
    for drops in (1, 2, 7, 9):
        await bench.arm(2)
        await bench.tick(store=1)
        await set_held(bench, DEPTH)
        for _ in range(drops):
            records = item_records(rng, rng.randint(1, ITEM_MAX), trig=rng.randrange(2))
            outs = await push_item(bench, records, dict(store=1))
            assert outs[0]["dropped_trig"] == (records[0] >> 55) & 1
            assert bench.model.held() == DEPTH
        await set_held(bench, DEPTH - ITEM_MAX)
        records = item_records(rng, ITEM_MAX)
        await push_item(bench, records, dict(store=1))
        bench.read_back = []
        await bench.drain_all()
        head = Record.unpack(bench.read_back[-ITEM_MAX])
        assert head.lost == 1 and head.lost_count == min(drops, 7), head
        dut._log.info("cover: cp_ring_full_drop (%d items dropped, lost_count %d)",
                      drops, head.lost_count)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def items_clear_mid_item(dut):
    """An arm (clear_i) at every record of an item, in PRETRIG and after the trigger: the
    rest of the item is discarded though pushed while storing, the buffer stays in step
    with the front end (the next push after the item is a head) and the next item is
    written whole. Cover points: none."""
    bench = Bench(dut, random.Random("rec-ring-items-clear"))
    await bench.start()
    rng = bench.rng
    for pretrig in (1, 0):
        for length in range(1, ITEM_MAX + 1):
            for at in range(length + 1):
                await bench.arm(PRE_DEPTH)
                if not pretrig:
                    await bench.tick(store=1)
                source = ItemSource(bench, rng)
                for _ in range(rng.randrange(0, DEPTH // 2)):
                    await bench.tick(store=1, pretrig=pretrig, **source.next(0.5))
                while source.busy():
                    await bench.tick(store=1, pretrig=pretrig, **source.next())
                records = item_records(rng, length)
                # The arm cycle takes no push (store_i is low in it, spec 12); the
                # rest of the item comes while storing again.
                levels = [dict(store=1, pretrig=pretrig) if k < at else
                          dict(clear=1) if k == at else dict(store=1, pretrig=1)
                          for k in range(length)]
                await push_item(bench, records, levels)
                if at == length:
                    await bench.tick(clear=1)
                assert bench.model.held() == 0, "records of an item cut by clear_i kept"
                # Into PRETRIG with pre_depth PRE_DEPTH, a new item: written whole.
                records = item_records(rng, rng.randint(1, ITEM_MAX))
                outs = await push_item(bench, records, dict(store=1, pretrig=1))
                assert outs[0]["stored"] == 1 and bench.model.held() == len(records)
                bench.read_back = []
                await bench.tick(store=1)
                await bench.drain_all()
                assert bench.read_back == records


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def items_follow_head(dut):
    """The rest of an item follows its head's decision whatever the state in its cycles:
    a head written after the trigger, then store_i low (the count completed, a halt);
    a head taken in FLUSH after a disarm (push_capt_i), the rest without push_capt_i or
    flush_capt_i; a head written in PRETRIG, then a disarm; a head discarded (not
    storing, no push_capt_i, pre_depth 0) with the rest pushed while storing; a head
    dropped while entries are freed under its rest. stored_o, stored_trig_o and
    dropped_trig_o only for heads. Cover points: none."""
    bench = Bench(dut, random.Random("rec-ring-items-follow-head"))
    await bench.start()
    rng = bench.rng
    quiet = dict()
    # (levels of the head, levels of the rest, pre_depth, written)
    cases = [
        (dict(store=1), quiet, 2, True),
        (dict(store=1), dict(flush_capt=1), 2, True),
        (dict(flush_capt=1, push_capt=1), quiet, 2, True),
        (dict(flush_capt=1, push_capt=1), dict(flush_capt=1), 2, True),
        (dict(store=1, pretrig=1), quiet, 3, True),
        (dict(store=1, pretrig=1), dict(store=1), 3, True),
        (quiet, dict(store=1), 2, False),
        (quiet, dict(store=1, pretrig=1), 2, False),
        (dict(flush_capt=1), dict(flush_capt=1, push_capt=1), 2, False),
        (dict(push_capt=1), dict(store=1, push_capt=1), 2, False),
        (dict(store=1, pretrig=1), dict(store=1, pretrig=1), 0, False),
        (dict(store=1, pretrig=1), dict(store=1), 0, False),
    ]
    for head_levels, rest_levels, pre_depth, written in cases:
        for length in range(1, ITEM_MAX + 1):
            await bench.arm(pre_depth)
            if not head_levels.get("pretrig"):
                await pretrig_fill(bench, rng.randrange(0, 3))
                await bench.tick(store=1)
            held = bench.model.held()
            records = item_records(rng, length, trig=1)
            outs = await push_item(bench, records, [head_levels] + [rest_levels] * (length - 1))
            assert outs[0]["stored"] == int(written) and outs[0]["stored_trig"] == int(written)
            assert outs[0]["dropped_trig"] == 0
            kept = bench.model.held() - held
            assert kept == (length if written else 0), \
                f"head {head_levels}, rest {rest_levels}: {kept} of {length} records written"
    # A head dropped for a full buffer, entries freed while its rest comes: rest dropped.
    for length in range(2, ITEM_MAX + 1):
        await bench.arm(1)
        await bench.tick(store=1)
        await set_held(bench, DEPTH)
        for _ in range(length):
            await bench.tick(store=1, rd_en=1)
        records = item_records(rng, length)
        levels = [dict(store=1)] + [dict(store=1, commit=1, commit_len=1)] * (length - 1)
        outs = await push_item(bench, records, levels)
        assert outs[0]["stored"] == 0
        assert bench.model.held() == DEPTH - (length - 1)


class ItemCaptures:
    """Random captures with items, as the controller, front end and writer would make
    them: pushes in every state (items straddle every state change), arms in mid-item,
    the writer reading ahead and committing random lengths (bursts ending inside an
    item)."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.source = ItemSource(bench, rng)
        self.items_checked = 0
        self.drained = 0      # captures drained to an empty buffer and checked

    async def cycle(self, start_prob, capt_prob, trig_prob=0.0, read_prob=0.0,
                    commit_prob=0.0, **levels):
        bench, rng, model = self.bench, self.rng, self.bench.model
        fields = self.source.next(start_prob, trig_prob)
        rd_en = int(not levels.get("pretrig") and not levels.get("clear")
                    and model.avail_raw() > 0 and rng.random() < read_prob)
        uncommitted = (model.rp - model.cp) % model.ptr_mod
        commit = int(not levels.get("clear") and uncommitted > 0 and rng.random() < commit_prob)
        out = await bench.tick(rd_en=rd_en, commit=commit,
                               commit_len=rng.randint(1, uncommitted) if commit else 0,
                               push_capt=fields["push"] & int(rng.random() < capt_prob),
                               **fields, **levels)
        if levels.get("pretrig") and levels.get("store"):
            keep = min(bench.pre_depth, PRE_DEPTH)
            assert model.held() <= max(keep, ITEM_MAX), "pre-trigger region too large"
        return out

    async def capture(self, label):
        bench, rng = self.bench, self.rng
        pre_depth = rng.choice([0, 1, 2, ITEM_MAX, PRE_DEPTH // 2, PRE_DEPTH, 63])
        start = rng.choice([0.3, 0.8, 1.0])
        capt = rng.choice([0.0, 0.5, 1.0])
        bench.pre_depth = pre_depth
        # The arm may come in mid-item; ts_clear keeps store low for two cycles. A read
        # of the capture before lands in the arm cycle.
        await self.cycle(start, capt, clear=1)
        first_read = len(bench.read_back)
        for _ in range(2):
            await self.cycle(start, capt, pretrig=1)
        for _ in range(rng.randrange(0, 3 * DEPTH)):
            await self.cycle(start, capt, store=1, pretrig=1)
        if rng.random() < 0.15:
            # Disarmed before any trigger: IDLE, pushes discarded.
            for _ in range(rng.randrange(0, 8)):
                await self.cycle(start, capt)
            return
        read_prob = rng.choice([0.05, 0.3, 0.8, 1.0])
        commit_prob = rng.choice([0.1, 0.3, 0.7])
        for _ in range(rng.randrange(0, 6 * DEPTH)):
            await self.cycle(start, capt, 0.2, read_prob, commit_prob, store=1)
        end = rng.choice(["count", "disarm", "halt"])
        flush_capt = end == "disarm"
        for _ in range(8 * DEPTH):
            if end == "halt":
                await self.cycle(start, capt)
                if bench.model.held() == 0 or rng.random() < 0.05:
                    break
                continue
            if end == "disarm" and rng.random() < 0.05:
                flush_capt = False
            await self.cycle(start, capt, 0.2, read_prob, commit_prob,
                             flush_capt=int(flush_capt))
            if not flush_capt and not self.source.busy() and bench.model.held() == 0:
                break
        if end != "halt" and bench.model.held() == 0:
            self.check_whole_items(bench.read_back[first_read:], label)

    def check_whole_items(self, read, label):
        """Records a drained capture read: whole items, each as its front end pushed it
        (head first, lost fields only on the head)."""
        pushed = self.source.pushed
        for item in split_items(read):
            start = self.source.index_of.get(item[0] & ~LOST_FIELDS)
            assert start is not None, f"capture {label}: a record read that was never pushed"
            assert start in self.source.heads, f"capture {label}: read starts inside an item"
            assert [r & ~LOST_FIELDS for r in item] == pushed[start:start + len(item)], (
                f"capture {label}: an item read in part or out of order: read at pushed "
                f"{[self.source.index_of.get(r & ~LOST_FIELDS) for r in item]}, heads among "
                f"them {[self.source.index_of.get(r & ~LOST_FIELDS) in self.source.heads for r in item]}")
            assert not item[-1] & ITEM_CONT, f"capture {label}: an item read in part"
            assert not any(r & LOST_FIELDS for r in item[1:]), \
                f"capture {label}: lost fields on a record that is no head"
        self.items_checked += len(split_items(read))
        self.drained += 1


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def items_random_against_model(dut):
    """Random item captures cycle by cycle against RingModel: random item lengths,
    pushes in every state, arms in mid-item, random reads and commits, drops at a full
    buffer, resets in operation in mid-item; every output every cycle. The records read
    back form whole items. Cover points: cp_reset_in_operation."""
    rng = random.Random("rec-ring-items-random")
    bench = Bench(dut, rng)
    await bench.start()
    captures = ItemCaptures(bench, rng)
    count = 100 * max(1, min(8, 32 // PRE_DEPTH))
    for capture in range(count):
        await captures.capture(capture)
        if capture % (count // 4) == count // 4 - 1:
            # Reset in operation, with an item half pushed and records held.
            await captures.cycle(1.0, 0.5, clear=1)
            await captures.cycle(1.0, 0.5, store=1)
            for _ in range(DEPTH // 2 + 1):
                await captures.cycle(1.0, 0.5, store=1)
            for _ in range(20):
                if ITEM_MAX == 1 or captures.source.busy():
                    break
                await captures.cycle(1.0, 0.5, store=1)
            dut.rst_ni.value = 0
            await Timer(2, unit="ns")
            assert read_int(dut.held_o) == 0 and read_int(dut.avail_o) == 0
            assert read_int(dut.empty_o) == 1 and read_int(dut.ovf_o) == 0
            dut._log.info("cover: cp_reset_in_operation (item under way: %s)",
                          captures.source.busy())
            for _ in range(3):
                await FallingEdge(dut.clk_i)
            bench.model.reset()
            captures.source.reset()
            dut.rst_ni.value = 1
    dut._log.info("items random: %d cycles, %d records read back, %d items of %d drained "
                  "captures checked whole", bench.cycle, len(bench.read_back),
                  captures.items_checked, captures.drained)
    assert captures.drained >= count // 4, "too few drained captures to check"
