"""Unit test of ot_capture_path (buffer, controller and writer together) with items of
several records (spec 7.1 to 7.5, 8, 12): a Python front end pushes items of random
length 1..ITEM_MAX, with random hits, arms and disarms, post_count and trig_count;
cocotbext-axi's AxiRamWrite is the memory, with random ready stalls and injected
SLVERR and DECERR responses.

Every cycle the controller and the buffer are compared with CtrlModel and RingModel
(the writer's reads, commits, idle and bus error, which follow the memory's pace, are
the models' inputs), the trigger address with TrigAddrModel, wr_ptr_o and wrap_o with
the acknowledged bursts. Each W beat must be the model's next record read, and the
item it belongs to must have been pushed whole before it (no half-formed item reaches
the bus). At the end of each capture memory must hold exactly the predicted records in
order: whole items as the front end pushed them, lost and lost_count on heads only and
as the drops say, the trigger address at the trigger item's head, post_count items
after it; after a bus error only the last item below wr_ptr_o may be cut. With a
memory that never stalls, an item of ITEM_MAX records on every lane at once, in
every round, is never dropped (spec 7.1).
"""
BUILD = {
    "toplevel": "tb_capture_path",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_ram_1r1w.sv", "rtl/common/ot_rec_ring.sv",
                "rtl/common/ot_capture_ctrl.sv", "rtl/common/ot_axi_writer.sv",
                "rtl/common/ot_capture_path.sv", "tests/unit/tb_capture_path.sv"],
    "variants": [
        {"name": "im4", "parameters": {"ITEM_MAX": 4}},
        {"name": "im4_pd4", "parameters": {"PRE_DEPTH": 4, "ITEM_MAX": 4, "BURST_LEN": 3,
                                           "MAX_OUTSTANDING": 1}},
        {"name": "im2_pd8", "parameters": {"PRE_DEPTH": 8, "ITEM_MAX": 2, "BURST_LEN": 5,
                                           "N_HIT": 1}},
        {"name": "im1", "parameters": {"ITEM_MAX": 1, "N_HIT": 4}},
        {"name": "nh8_pd1", "parameters": {"N_HIT": 8, "PRE_DEPTH": 1, "ITEM_MAX": 1,
                                           "BURST_LEN": 1, "MAX_OUTSTANDING": 1}},
    ],
    "timeout_s": 900,
}

import ast
import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.constants import AxiResp

from common import axi_stalls
from common.axi_stalls import stall_gen
from model.capture_model import (CtrlModel, RingModel, TrigAddrModel, buffer_depth,
                                 retained_items, split_items)
from model.ot_types import (AXI_DECERR, AXI_EXOKAY, AXI_SLVERR, CAP_FLUSH,
                            CAP_HALTED, CAP_IDLE, CAP_PRETRIG, CAP_TRIGGERED, GlbCfg)

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
N_HIT = PARAMS.get("N_HIT", 2)
PRE_DEPTH = PARAMS.get("PRE_DEPTH", 32)
ITEM_MAX = PARAMS.get("ITEM_MAX", 1)
BURST_LEN = PARAMS.get("BURST_LEN", 16)
MAX_OUTSTANDING = PARAMS.get("MAX_OUTSTANDING", 2)
DEPTH = buffer_depth(PRE_DEPTH, N_HIT, ITEM_MAX)
STATE_NAMES = {CAP_IDLE: "IDLE", CAP_PRETRIG: "PRETRIG", CAP_TRIGGERED: "TRIGGERED",
               CAP_FLUSH: "FLUSH", CAP_HALTED: "HALTED"}
ITEM_CONT = 1 << 63
TRIGGER = 1 << 55
LOST_FIELDS = (1 << 56) | (7 << 58)
SEQ_BITS = 24
SEQ_MASK = (1 << SEQ_BITS) - 1
# Random block bits of a record: everything but the sequence number, trigger, lost,
# lost_count and item_cont; at ITEM_MAX 1 the odeon-trig reserved bits stay 0 too.
BLOCK_BITS = ((((1 << 55) - 1) & ~SEQ_MASK) | (1 << 57)
              | ((3 << 61) if ITEM_MAX > 1 else 0))
# Cycles a sticky error flag may lag the response that raised it.
FLAG_LAG = 2
# ring_base and ring_size a capture may use: ring ends and 4 KB boundaries inside.
MEM_BASE = 0x0010_0000


def read_int(handle):
    value = handle.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


class Event:
    """One front-end event: its strobe cycle, hit and the item it pushes."""

    def __init__(self, channel, strobe, hit, trigger, capt, ready, records):
        self.channel = channel
        self.strobe = strobe
        self.hit = hit
        self.trigger = trigger
        self.capt = capt
        self.ready = ready
        self.records = records
        self.head_cycle = None
        self.last_cycle = None


class FrontEnd:
    """A block's front end and packer, as the capture path sees them (spec 7.3, 7.5):
    events on N_HIT channels, each with a hit (the controller's hit_i in its strobe
    cycle) and an item of 1..ITEM_MAX records pushed one to six cycles later, in
    consecutive cycles, head first with push_len and the trigger bit (hit & fire in
    the strobe cycle), item_cont on all but the last; capt is the controller's capture
    in the strobe cycle; a captured event is in flight (inflight_i) from the cycle after
    its strobe through its head's push, and push_capt_i is high on each of its records.
    An event not yet pushing in a ts_clear cycle is discarded (spec 4.4)."""

    def __init__(self, rng):
        self.rng = rng
        self.seq = 0
        self.waiting = []          # events strobed, item not started
        self.pushing = None        # event whose item is being pushed
        self.rest = []
        self.by_seq = {}           # sequence number -> (event, index in its item)
        self.event_prob = 0.0
        self.hit_prob = 0.3
        self.events = []
        # Rounds: an event of ITEM_MAX records on every lane in one strobe cycle,
        # round_gap cycles apart while the controller stores; each entry the hit mask.
        self.round_hits = []
        self.round_gap = 0
        self.next_round = 0

    def reset(self):
        self.waiting = []
        self.pushing = None
        self.rest = []

    def make_item(self, length, trigger):
        records = []
        for index in range(length):
            record = (self.rng.getrandbits(64) & BLOCK_BITS) | (self.seq & SEQ_MASK)
            self.seq += 1
            if index == 0 and trigger:
                record |= TRIGGER
            if index < length - 1:
                record |= ITEM_CONT
            records.append(record)
        return records

    def step(self, cycle, pre):
        """This cycle's hit_i, inflight_i and push fields, from the controller's
        comb outputs (model) of this cycle."""
        rng = self.rng
        if pre["ts_clear"]:
            self.waiting = []
        push = {"push": 0, "push_rec": rng.getrandbits(64), "push_len": rng.randrange(8),
                "push_capt": 0}
        head = None
        if self.rest:
            record = self.rest.pop(0)
            push = {"push": 1, "push_rec": record, "push_len": rng.randrange(8),
                    "push_capt": self.pushing.capt}
            if not self.rest:
                self.pushing.last_cycle = cycle
        else:
            ready = [e for e in self.waiting if e.ready <= cycle]
            if ready:
                event = ready[0]
                self.waiting.remove(event)
                self.pushing = event
                head = event
                event.head_cycle = cycle
                self.rest = list(event.records[1:])
                if not self.rest:
                    event.last_cycle = cycle
                push = {"push": 1, "push_rec": event.records[0],
                        "push_len": len(event.records), "push_capt": event.capt}
        inflight = 0
        for event in self.waiting:
            if event.capt and event.strobe < cycle:
                inflight |= 1 << event.channel
        if head is not None and head.capt:
            inflight |= 1 << head.channel
        hit = 0
        if self.round_hits and pre["store"] and cycle >= self.next_round:
            hits = self.round_hits.pop(0)
            self.next_round = cycle + self.round_gap
            for channel in range(N_HIT):
                is_hit = (hits >> channel) & 1
                hit |= is_hit << channel
                trigger = is_hit & pre["fire"]
                event = Event(channel, cycle, is_hit, trigger, pre["capture"], cycle + 1,
                              self.make_item(ITEM_MAX, trigger))
                for index, record in enumerate(event.records):
                    self.by_seq[record & SEQ_MASK] = (event, index)
                self.events.append(event)
                self.waiting.append(event)
        for channel in range(N_HIT):
            if rng.random() < self.event_prob and len(self.waiting) < 8:
                is_hit = int(rng.random() < self.hit_prob)
                hit |= is_hit << channel
                length = rng.randint(1, ITEM_MAX)
                trigger = is_hit & pre["fire"]
                event = Event(channel, cycle, is_hit, trigger, pre["capture"],
                              cycle + rng.randint(1, 6),
                              self.make_item(length, trigger))
                for index, record in enumerate(event.records):
                    self.by_seq[record & SEQ_MASK] = (event, index)
                self.events.append(event)
                self.waiting.append(event)
        return hit, inflight, push


class Capture:
    """What one capture (arm to arm) did, for the end-of-capture checks."""

    def __init__(self, index, arm_cycle, glb):
        self.index = index
        self.arm_cycle = arm_cycle
        self.glb = glb
        self.base = glb.ring_base & ~7 & 0xFFFFFFFF
        self.size = glb.ring_size & ~7 & 0xFFFFFFFF
        self.written = []          # records the buffer model wrote, in order
        self.pre_count = 0         # of them written in PRETRIG cycles
        self.reads = []            # records the writer read, in order (model data)
        self.beats = []            # W beats accepted (data)
        self.bursts = collections.deque()   # lengths of issued bursts not yet answered
        self.acked = 0             # records acknowledged OKAY before any error
        self.err_cycle = None
        self.dropped_items = 0     # items dropped since the last written head
        self.lost_expect = {}      # head sequence number -> drops it must report
        self.trig_seq = None       # the controller's trigger item head (stored_trig)
        self.trig_lost = False
        self.triggered = False
        self.stopped = False


class Bench:
    """Drives the front end at the falling edge, compares the capture path with the
    models every cycle and checks memory at the end of every capture."""

    def __init__(self, dut, name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(name)
        self.front = FrontEnd(random.Random(name + "-front"))
        self.cycle = 0
        self.arm = 0
        self.glb = GlbCfg()
        self.inject = {}           # B response index (since reset) -> response
        self.b_seen = 0
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                               reset_active_level=False, size=2**32)
        original_send = self.ram.b_channel.send

        async def send_with_injection(b_txn):
            # One ID: responses come in issue order, so a count names the burst.
            if self.b_seen in self.inject:
                b_txn.bresp = AxiResp(self.inject.pop(self.b_seen))
            self.b_seen += 1
            await original_send(b_txn)

        self.ram.b_channel.send = send_with_injection
        self.covers = set()
        self.captures = []
        self.checked = 0
        self.model_reset()

    stalls = axi_stalls.stalls

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    def seen(self, what):
        if what not in self.covers:
            self.covers.add(what)
            self.log.info("seen: %s", what)

    def model_reset(self):
        self.ctrl = CtrlModel(N_HIT)
        self.ring = RingModel(PRE_DEPTH, item_max=ITEM_MAX, depth=DEPTH)
        self.trig = TrigAddrModel()
        self.capture = None
        self.wr_ptr = 0
        self.wrap = 0
        self.prev_aw = (0, 0)      # (awvalid, awready) of the cycle before
        self.latched_size = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        Clock(dut.clk_i, 20, unit="ns").start(start_high=False)
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.arm_i.value = 0
        dut.hit_i.value = 0
        dut.inflight_i.value = 0
        dut.push_i.value = 0
        dut.push_rec_i.value = 0
        dut.push_len_i.value = 0
        dut.push_capt_i.value = 0
        dut.glb_cfg_i.value = self.glb.pack()

    async def reset_in_operation(self):
        """Reset with the design busy: every output returns to its reset value at once."""
        dut = self.dut
        self.finish_capture("reset")
        dut.rst_ni.value = 0
        await Timer(2, unit="ns")
        for name, value in (("trig_o", 0), ("wr_ptr_o", 0), ("ovf_o", 0), ("bus_err_o", 0),
                            ("busy_o", 0), ("wrap_o", 0), ("done_o", 0), ("trig_addr_o", 0),
                            ("trig_addr_valid_o", 0), ("obs_held_o", 0), ("obs_avail_o", 0),
                            ("m_axi_awvalid", 0), ("m_axi_wvalid", 0)):
            assert read_int(getattr(dut, name)) == value, f"{name} not reset at once"
        self.arm = 0
        self.drive_idle()
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        # The slave's queues are flushed by its own reset handling; bursts cut by the
        # reset never get a response the count could see.
        self.model_reset()
        self.front.reset()
        self.inject = {}
        self.b_seen = 0
        dut.rst_ni.value = 1
        self.cover("cp_reset_in_operation")

    # ------------------------------------------------------------ per cycle
    async def tick(self):
        dut, ctrl, ring = self.dut, self.ctrl, self.ring
        n = self.cycle
        wr_idle_now = read_int(dut.obs_wr_idle_o)
        pre = ctrl.comb(self.arm, wr_idle_now)
        hit, inflight, push = self.front.step(n, pre)
        dut.arm_i.value = self.arm
        dut.hit_i.value = hit
        dut.inflight_i.value = inflight
        dut.push_i.value = push["push"]
        dut.push_rec_i.value = push["push_rec"]
        dut.push_len_i.value = push["push_len"]
        dut.push_capt_i.value = push["push_capt"]
        dut.glb_cfg_i.value = self.glb.pack()
        await ReadOnly()
        obs = {name: read_int(getattr(dut, "obs_" + name + "_o")) for name in (
            "state", "store", "pretrig", "flush_capt", "drain", "flush", "trig_lost", "avail",
            "held", "empty", "stored", "stored_trig", "dropped_trig", "rd_en", "commit",
            "commit_len", "wr_idle", "wr_bus_err")}
        where = f"cycle {n}"
        assert obs["wr_idle"] == wr_idle_now, f"{where}: idle_o changed within the cycle"
        # The no-half-formed-item rule at the buffer: the writer reads only records of
        # complete items, which the model's avail counts.
        if obs["rd_en"]:
            assert not pre["pretrig"] and ring.avail_raw() > 0, (
                f"{where}: rd_en with no complete item in the buffer (model avail "
                f"{ring.avail_raw()}, held {ring.held()})")
        if obs["commit"]:
            assert obs["commit_len"] <= (ring.rp - ring.cp) % ring.ptr_mod, \
                f"{where}: commit of {obs['commit_len']} beyond the records read"
        wp_before = ring.wp
        rout = ring.step({"clear": pre["arm_start"], "store": pre["store"],
                          "pretrig": pre["pretrig"], "pre_depth": ctrl.glb.pre_depth,
                          **push, "flush_capt": pre["flush_capt"], "rd_en": obs["rd_en"],
                          "commit": obs["commit"], "commit_len": obs["commit_len"]})
        cout = ctrl.step({"arm": self.arm, "hit": hit, "glb_cfg": self.glb,
                          "wr_idle": obs["wr_idle"], "ring_empty": rout["empty"],
                          "bus_err": obs["wr_bus_err"], "inflight": inflight,
                          "push_capt": push["push_capt"], "stored": rout["stored"],
                          "stored_trig": rout["stored_trig"],
                          "dropped_trig": rout["dropped_trig"], "comb": pre})
        # The controller and the buffer against their models.
        checks = [("state", obs["state"], cout["state"]), ("store", obs["store"], cout["store"]),
                  ("pretrig", obs["pretrig"], cout["pretrig"]),
                  ("flush_capt", obs["flush_capt"], cout["flush_capt"]),
                  ("drain", obs["drain"], cout["drain"]), ("flush", obs["flush"], cout["flush"]),
                  ("trig_lost", obs["trig_lost"], cout["trig_lost"]),
                  ("avail", obs["avail"], rout["avail"]), ("held", obs["held"], rout["held"]),
                  ("empty", obs["empty"], rout["empty"]),
                  ("stored", obs["stored"], rout["stored"]),
                  ("stored_trig", obs["stored_trig"], rout["stored_trig"]),
                  ("dropped_trig", obs["dropped_trig"], rout["dropped_trig"])]
        for port in ("ts", "ts_clear", "arm_start", "capture", "fire", "trig", "busy", "done"):
            checks.append((port + "_o", read_int(getattr(dut, port + "_o")), cout[port]))
        checks.append(("ovf_o", read_int(dut.ovf_o), rout["ovf"]))
        for name, got, want in checks:
            assert got == want, (
                f"{where} ({STATE_NAMES.get(cout['state'])}): {name} {got}, model {want}; "
                f"push {push['push']} rec {push['push_rec']:#x} len {push['push_len']} "
                f"head {rout['head']}, held {rout['held']}")
        self.after_cycle(n, pre, push, rout, cout, obs, wp_before)
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        return cout

    def after_cycle(self, n, pre, push, rout, cout, obs, wp_before):
        dut, ring = self.dut, self.ring
        if pre["arm_start"]:
            self.finish_capture("arm")
            self.capture = Capture(len(self.captures), n, self.glb)
            self.captures.append(self.capture)
        cap = self.capture
        # What the buffer wrote and read (model), for the end-of-capture prediction.
        if cap is not None and not pre["arm_start"]:
            if rout["written"]:
                record = ring.mem[wp_before % ring.depth]
                cap.written.append(record)
                if pre["pretrig"]:
                    cap.pre_count += 1
                if rout["head"]:
                    if not pre["pretrig"]:
                        cap.lost_expect[record & SEQ_MASK] = min(cap.dropped_items, 7)
                        cap.dropped_items = 0
                    if rout["stored_trig"] and cout["state"] in (CAP_TRIGGERED, CAP_FLUSH) \
                            and cap.trig_seq is None and not cap.trig_lost:
                        cap.trig_seq = record & SEQ_MASK
            elif rout["head"] and rout["taken"] and not pre["pretrig"]:
                cap.dropped_items += 1
                if rout["dropped_trig"] and cap.trig_seq is None and \
                        cout["state"] in (CAP_TRIGGERED, CAP_FLUSH):
                    cap.trig_lost = True
            if obs["rd_en"]:
                cap.reads.append(ring.rd_data)
            if cout["state"] == CAP_TRIGGERED:
                cap.triggered = True
            if cout["stop"]:
                cap.stopped = True
        # The bus: beats, bursts and responses; wr_ptr_o, wrap_o, bus_err_o.
        s = {name: read_int(getattr(dut, "m_axi_" + name)) for name in (
            "awvalid", "awready", "awlen", "wvalid", "wready", "wdata", "wlast", "bvalid",
            "bready", "bresp")}
        if pre["arm_start"]:
            self.latched_size = self.glb.ring_size
        texp = self.trig.step({"start": pre["arm_start"], "ring_base": cout["ring_base"],
                               "ring_size": self.latched_size,
                               "w_hs": s["wvalid"] & s["wready"], "w_data": s["wdata"],
                               "w_last": s["wlast"], "b_hs": s["bvalid"] & s["bready"],
                               "b_resp": s["bresp"], "trig_lost": cout["trig_lost"]})
        got = (read_int(dut.trig_addr_o), read_int(dut.trig_addr_valid_o))
        assert got == (texp["trig_addr"], texp["trig_addr_valid"]), (
            f"cycle {n}: trig_addr_o {got[0]:#x} valid {got[1]}, model "
            f"{texp['trig_addr']:#x} valid {texp['trig_addr_valid']}")
        wr_ptr, wrap, bus_err = (read_int(dut.wr_ptr_o), read_int(dut.wrap_o),
                                 read_int(dut.bus_err_o))
        if cap is None or pre["arm_start"]:
            assert (wr_ptr, wrap) == (self.wr_ptr, self.wrap), \
                f"cycle {n}: wr_ptr_o {wr_ptr:#x} wrap_o {wrap}, expected {self.wr_ptr:#x} {self.wrap}"
            if pre["arm_start"]:
                self.wr_ptr, self.wrap = cap.base, 0
            self.prev_aw = (s["awvalid"], s["awready"])
            return
        assert (wr_ptr, wrap) == (self.wr_ptr, self.wrap), (
            f"cycle {n}: wr_ptr_o {wr_ptr:#x} wrap_o {wrap}, expected {self.wr_ptr:#x} "
            f"{self.wrap} ({cap.acked} records acknowledged)")
        assert obs["wr_bus_err"] == bus_err
        if cap.err_cycle is None or n <= cap.err_cycle:
            assert bus_err == 0, f"cycle {n}: bus_err_o without an error response"
        elif n > cap.err_cycle + FLAG_LAG:
            assert bus_err == 1, f"cycle {n}: bus_err_o low after the error response"
        if s["awvalid"] and not (self.prev_aw[0] and not self.prev_aw[1]):
            cap.bursts.append(s["awlen"] + 1)
        self.prev_aw = (s["awvalid"], s["awready"])
        if s["wvalid"] and s["wready"]:
            index = len(cap.beats)
            assert index < len(cap.reads), f"cycle {n}: W beat {index} before its record was read"
            assert s["wdata"] == cap.reads[index], (
                f"cycle {n}: W beat {index} {s['wdata']:#x}, the record read "
                f"{cap.reads[index]:#x}")
            cap.beats.append(s["wdata"])
            # No half-formed item: every record of this beat's item was pushed before.
            event, _ = self.front.by_seq[s["wdata"] & SEQ_MASK]
            assert event.last_cycle is not None and event.last_cycle < n, (
                f"cycle {n}: W beat of an item whose last record was pushed at cycle "
                f"{event.last_cycle}")
        if s["bvalid"] and s["bready"]:
            assert cap.bursts, f"cycle {n}: B response with no burst issued"
            length = cap.bursts.popleft()
            if s["bresp"] in (AXI_SLVERR, AXI_DECERR):
                if cap.err_cycle is None:
                    cap.err_cycle = n
                    self.cover("cp_axi_err_halt")
            elif cap.err_cycle is None:
                cap.acked += length
                # wr_ptr_o moves over the burst at the end of its response cycle.
                if cap.size:
                    self.wr_ptr = cap.base + (8 * cap.acked) % cap.size
                    self.wrap = int(self.wrap or 8 * cap.acked >= cap.size)

    # ------------------------------------------------------- end of capture
    def finish_capture(self, why):
        cap = self.capture
        if cap is None:
            return
        self.capture = None
        self.check_capture(cap, why)

    def check_capture(self, cap, why):
        glb = cap.glb
        where = f"capture {cap.index} (armed at cycle {cap.arm_cycle}, ended by {why})"
        violations = read_int(self.dut.axi_violations_o)
        assert violations == 0, f"{where}: {violations} AXI protocol violations (see the log)"
        expected = retained_items(cap.written, glb.pre_depth, PRE_DEPTH, ITEM_MAX,
                                  cap.pre_count) if cap.triggered else []
        # What left the buffer is the prediction, in order (nothing is read in PRETRIG).
        assert cap.reads == expected[:len(cap.reads)], \
            f"{where}: the writer read other records than the prediction"
        # Ended and drained: the next arm took effect, or the test ended with the
        # capture over; no error, a ring, a trigger.
        clean = why != "reset" and cap.err_cycle is None and cap.size >= 8 and cap.triggered
        if clean:
            assert cap.reads == expected, (
                f"{where}: {len(cap.reads)} records read, {len(expected)} predicted")
            assert len(cap.beats) == len(cap.reads), f"{where}: records read but not sent"
            assert cap.acked == len(cap.beats), f"{where}: beats not acknowledged"
        # Memory: the records sent, the newest ring_size / 8 of them (below wr_ptr_o
        # the acknowledged ones; after a bus error the answered bursts' beats too).
        # A reset may cut a burst whose beats the memory has not all stored.
        acked = expected[:cap.acked]
        words = cap.size // 8
        sent = cap.acked if why == "reset" else len(cap.beats)
        if words:
            for index in range(max(0, len(cap.beats) - words), sent):
                addr = cap.base + (8 * index) % cap.size
                got = int.from_bytes(self.ram.read(addr, 8), "little")
                assert got == expected[index], (
                    f"{where}: memory {addr:#x} {got:#x}, predicted record {index} "
                    f"{expected[index]:#x}")
        # Whole items as the front end pushed them; after a bus error the last item
        # below wr_ptr_o may be cut (its last record there has item_cont 1).
        items = split_items(acked)
        for number, item in enumerate(items):
            event, first = self.front.by_seq[item[0] & SEQ_MASK]
            assert first == 0, f"{where}: item {number} in memory starts inside an item"
            pushed = event.records
            cut = number == len(items) - 1 and item[-1] & ITEM_CONT
            if cut:
                assert cap.err_cycle is not None or not clean, \
                    f"{where}: memory ends with part of an item without a bus error"
                self.seen("an item cut at the end of memory")
                assert [r & ~LOST_FIELDS for r in item] == pushed[:len(item)], \
                    f"{where}: item {number} in memory differs from the one pushed"
            else:
                assert [r & ~LOST_FIELDS for r in item] == pushed, \
                    f"{where}: item {number} in memory is not the item pushed"
            for record in item[1:]:
                assert not record & LOST_FIELDS, f"{where}: lost fields on a record that is no head"
            head = item[0]
            lost, lost_count = (head >> 56) & 1, (head >> 58) & 7
            want = cap.lost_expect.get(head & SEQ_MASK, 0)
            assert (lost, lost_count) == (int(want > 0), want), (
                f"{where}: head of item {number}: lost {lost} lost_count {lost_count}, "
                f"{want} items dropped before it")
            if want:
                self.seen("lost_count on an item's head")
        if clean and len(items) > 1 and any(len(i) > 1 for i in items):
            self.seen("items of several records in memory")
        # The trigger item: its head's address, post_count items after it.
        trig_index = next((k for k, r in enumerate(acked) if r & TRIGGER), None)
        if cap.trig_seq is not None and trig_index is not None:
            assert acked[trig_index] & SEQ_MASK == cap.trig_seq, \
                f"{where}: first flagged record in memory is not the controller's trigger item"
            if clean:
                assert read_int(self.dut.trig_addr_valid_o) == 1, f"{where}: trig_addr_valid_o low"
                assert read_int(self.dut.trig_addr_o) == cap.base + (8 * trig_index) % cap.size, \
                    f"{where}: trig_addr_o not the trigger item's head"
            if clean and cap.stopped and glb.post_count:
                after = split_items(acked[trig_index:])
                assert len(after) == 1 + glb.post_count, (
                    f"{where}: {len(after) - 1} items after the trigger item, post_count "
                    f"{glb.post_count}")
                self.seen("post_count items after the trigger item")
        if cap.stopped and clean:
            assert read_int(self.dut.done_o) == 1, f"{where}: done_o low after the count"
        self.checked += 1
        self.log.info("%s: %d written (%d in PRETRIG), %d read, %d acked, error %s, "
                      "trigger %s", where, len(cap.written), cap.pre_count, len(cap.reads),
                      cap.acked, cap.err_cycle, cap.trig_seq)

    # ------------------------------------------------------------ scenarios
    async def run(self, cycles):
        for _ in range(cycles):
            await self.tick()

    async def run_while(self, cond, limit):
        for _ in range(limit):
            if not cond():
                return
            await self.tick()

    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await self.tick()
        raise AssertionError(f"cycle {self.cycle}: {what} not reached in {limit} cycles "
                             f"(state {STATE_NAMES[self.ctrl.state]}, held {self.ring.held()})")

    def idle_now(self):
        return self.ctrl.state in (CAP_IDLE, CAP_HALTED) and read_int(self.dut.obs_wr_idle_o)

    async def session(self, glb, event_prob, trig_hold, end, inject=None, hit_prob=0.3,
                      rearm=False):
        """One capture: configure, arm, let it trigger, end it by 'count' (wait for
        done_o), 'disarm' (arm_i low some cycles after the trigger) or an injected bus
        error, then arm_i low and wait for the block to be idle. rearm: a new arm
        request during the flush, which takes effect when the flush is done, then a
        disarm in PRETRIG."""
        self.glb = glb
        self.front.event_prob = event_prob
        self.front.hit_prob = hit_prob
        for index, resp in (inject or {}).items():
            self.inject[self.b_seen + index] = resp
        await self.run(2)
        await self.run_until(self.idle_now, 20000, "idle before the arm")
        self.arm = 1
        await self.run_until(lambda: self.ctrl.state == CAP_PRETRIG, 50, "PRETRIG")
        await self.run_while(lambda: self.ctrl.state == CAP_PRETRIG, 4000)
        if self.ctrl.state == CAP_PRETRIG:
            self.log.info("cycle %d: no trigger, disarmed in PRETRIG", self.cycle)
        elif end == "disarm":
            await self.run(trig_hold)
        elif end == "count":
            await self.run_while(lambda: not self.ctrl.done and self.ctrl.state != CAP_HALTED,
                                 40000)
        else:
            await self.run_while(lambda: self.ctrl.state != CAP_HALTED, 20000)
        await self.run(self.rng.randrange(0, 30))
        self.arm = 0
        if rearm:
            await self.run(self.rng.randrange(1, 4))
            if self.ctrl.state == CAP_FLUSH:
                self.arm = 1
                await self.run_until(lambda: self.ctrl.state == CAP_PRETRIG
                                     or self.ctrl.state == CAP_HALTED, 40000, "the pending arm")
                self.seen("an arm request waiting for the flush")
                await self.run(self.rng.randrange(0, 2 * DEPTH))
                self.arm = 0
        await self.run_until(self.idle_now, 40000, "end of the capture")
        # Injections not reached stay out of the next capture.
        self.inject = {}
        self.front.event_prob = event_prob / 4
        await self.run(self.rng.randrange(2, 20))


def random_glb(rng, ring=True):
    size = rng.choice([8, 24, 8 * BURST_LEN + 8, 8 * 37, 0x1000, 0x400]) if ring else \
        rng.choice([0, 4, 7])
    base = MEM_BASE + rng.choice([0, 0x1000 - 8 * rng.randrange(1, 12),
                                  8 * rng.randrange(0, 4096)])
    return GlbCfg(ring_base=base | rng.choice([0, 0, 5]), ring_size=size | rng.choice([0, 3]),
                  pre_depth=rng.choice([0, 1, 2, ITEM_MAX, PRE_DEPTH // 2, PRE_DEPTH, 40]),
                  trig_mode=rng.randrange(2), flush_timeout=rng.choice([0, 3, 40, 0xFFFF]),
                  post_count=rng.choice([0, 1, 2, 5, 3 * PRE_DEPTH]),
                  trig_count=rng.choice([0, 1, 2, 3]))


async def make_bench(dut, name):
    bench = Bench(dut, name)
    await bench.start()
    return bench


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def items_directed(dut):
    """Directed captures: the count completing (post_count items after the trigger item),
    a disarm, a full buffer under long B stalls (whole items dropped, lost_count on heads),
    ring wraps and 4 KB splits cutting items across bursts, SLVERR and DECERR (memory
    ends at a burst boundary, possibly inside an item), no ring (ring_size below 8).
    Cover points: cp_axi_err_halt."""
    bench = await make_bench(dut, "capture-path-items-directed")
    rng = bench.rng
    base = MEM_BASE + 0x2000
    # The count, memory keeping up.
    await bench.session(GlbCfg(ring_base=base, ring_size=0x800, pre_depth=PRE_DEPTH,
                               post_count=7, trig_count=2), 0.2, 0, "count", hit_prob=0.02)
    # A disarm with random stalls.
    bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), stall_gen(rng, 0.3))
    await bench.session(GlbCfg(ring_base=base, ring_size=0x800, pre_depth=ITEM_MAX,
                               flush_timeout=5), 0.3, 200, "disarm", hit_prob=0.02)
    # A full buffer: the B channel held off, many events.
    bench.stalls(b=stall_gen(rng, 0.97))
    await bench.session(GlbCfg(ring_base=base, ring_size=0x1000, pre_depth=2,
                               post_count=4 * DEPTH), 0.6, 0, "count")
    # Ring wrap and a 4 KB boundary inside the ring.
    bench.stalls(stall_gen(rng, 0.2), stall_gen(rng, 0.2), stall_gen(rng, 0.2))
    await bench.session(GlbCfg(ring_base=MEM_BASE + 0x1000 - 8 * 11, ring_size=8 * 29,
                               pre_depth=PRE_DEPTH, flush_timeout=2), 0.4, 600, "disarm",
                        hit_prob=0.01, rearm=True)
    # Bus errors on the second and the first burst.
    for resp, burst in ((AXI_SLVERR, 1), (AXI_DECERR, 0), (AXI_SLVERR, 3)):
        bench.stalls(b=stall_gen(rng, 0.5), w=stall_gen(rng, 0.2))
        await bench.session(GlbCfg(ring_base=base, ring_size=0x800, pre_depth=PRE_DEPTH,
                                   flush_timeout=1), 0.5, 0, "error", inject={burst: resp})
    # No ring: the flush ends without a burst.
    bench.stalls()
    await bench.session(GlbCfg(ring_base=base, ring_size=4, pre_depth=3), 0.3, 100, "disarm")
    bench.finish_capture("end of test")
    assert bench.checked >= 8


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def items_random(dut):
    """Random captures: configurations, event rates, hits, trig_count, post_count,
    disarms, stalls, bus errors (SLVERR, DECERR, EXOKAY), arms in mid-item, resets in
    operation in mid-item and mid-burst; every cycle against the models, memory at the
    end of every capture. Cover points: cp_axi_err_halt, cp_reset_in_operation."""
    bench = await make_bench(dut, "capture-path-items-random")
    rng = bench.rng
    sessions = 60
    for index in range(sessions):
        bench.stalls(stall_gen(rng, rng.choice([0.0, 0.2, 0.5])),
                     stall_gen(rng, rng.choice([0.0, 0.2, 0.5])),
                     stall_gen(rng, rng.choice([0.0, 0.3, 0.8, 0.95])))
        end = rng.choice(["count", "count", "disarm", "disarm", "error"])
        glb = random_glb(rng, ring=rng.random() > 0.08)
        if end == "count" and not glb.post_count:
            glb.post_count = rng.randint(1, 2 * DEPTH)
        if end == "error" and (glb.ring_size & ~7) < 8:
            end = "disarm"
        inject = None
        if end == "error":
            inject = {rng.randrange(0, 4): rng.choice([AXI_SLVERR, AXI_DECERR])}
        elif rng.random() < 0.3:
            inject = {rng.randrange(0, 4): AXI_EXOKAY}
        await bench.session(glb, rng.choice([0.05, 0.2, 0.5]), rng.randrange(0, 800), end,
                            inject, hit_prob=rng.choice([0.01, 0.05, 0.3]),
                            rearm=rng.random() < 0.2)
        if index % 20 == 13:
            # Reset in operation: armed, with records and bursts under way.
            bench.glb = random_glb(rng)
            bench.front.event_prob = 0.5
            bench.arm = 1
            await bench.run(rng.randrange(20, 400))
            await bench.reset_in_operation()
    bench.finish_capture("end of test")
    assert bench.checked >= sessions
    bench.stalls()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def lanes_together(dut):
    """Every lane completes an item of ITEM_MAX records in the same strobe cycle,
    round after round, the pre-trigger records held at the trigger round, and the
    memory never stalls (AWREADY and WREADY high, B one cycle after the last beat):
    no item is dropped, ovf_o stays low, memory holds every item (spec 7.1)."""
    bench = await make_bench(dut, "capture-path-lanes-together")
    rng = bench.rng
    bench.stalls()
    lanes = N_HIT * ITEM_MAX
    for index, trig_lane in enumerate(rng.sample(range(N_HIT), min(N_HIT, 3))):
        # Two rounds before the trigger, the trigger round, four after it; a
        # round every 8 cycles per record lets the writer drain between rounds.
        gap = 8 * lanes + 8
        bench.front.round_hits = [0, 0, 1 << trig_lane, 0, 0, 0, 0]
        bench.front.round_gap = gap
        bench.front.next_round = 0
        glb = GlbCfg(ring_base=MEM_BASE + 0x4000 * (index + 1), ring_size=0x1000,
                     pre_depth=PRE_DEPTH, flush_timeout=0)
        await bench.session(glb, 0.0, 5 * gap, "disarm")
        cap = bench.captures[-1]
        assert not bench.front.round_hits, "rounds left over"
        assert cap.triggered, f"capture {index}: no trigger"
        assert len(cap.written) - cap.pre_count == 5 * lanes, \
            f"capture {index}: {len(cap.written) - cap.pre_count} records written after the trigger"
        assert read_int(dut.ovf_o) == 0 and not cap.dropped_items, \
            f"capture {index}: records dropped with a memory that never stalls"
        assert cap.trig_seq is not None and read_int(dut.trig_addr_valid_o) == 1
        dut._log.info("capture %d: %d lanes x %d records, trigger on lane %d, buffer of %d",
                      index, N_HIT, ITEM_MAX, trig_lane, DEPTH)
    bench.finish_capture("end of test")
    assert bench.checked == len(bench.captures)
