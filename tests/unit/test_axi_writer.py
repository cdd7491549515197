"""Unit test of ot_axi_writer against the burst rules of spec section 8, and
of its trigger-address tracking against TrigAddrModel cycle by cycle.

Python plays the capture buffer (registered read, avail, commit) and checks
every cycle; cocotbext-axi's AxiRamWrite is the slave, with pause generators
for ready stalls and a B-channel hook that injects SLVERR and DECERR.
"""
BUILD = {
    "toplevel": "tb_axi_writer",
    "sources": ["rtl/common/ot_pkg.sv", "rtl/common/ot_axi_writer.sv", "tests/unit/tb_axi_writer.sv"],
    "variants": [
        {"name": "default", "parameters": {}},
        {"name": "bl5_mo1", "parameters": {"BURST_LEN": 5, "MAX_OUTSTANDING": 1}},
        {"name": "aw_attr", "parameters": {"AW_ID": 9, "AW_CACHE": 6, "AW_PROT": 5}},
    ],
    "timeout_s": 900,
}

import ast
import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiWriteBus, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from common import axi_stalls
from common.axi_stalls import stall_gen
from model.capture_model import TrigAddrModel

PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
BURST_LEN = int(PARAMS.get("BURST_LEN", 16))
MAX_OUTSTANDING = int(PARAMS.get("MAX_OUTSTANDING", 2))
PTR_W = int(PARAMS.get("PTR_W", 7))
# AW attributes: parameters with the documented defaults (spec 1.1, 8).
AW_ID = int(PARAMS.get("AW_ID", 0))
AW_CACHE = int(PARAMS.get("AW_CACHE", 0b0011))
AW_PROT = int(PARAMS.get("AW_PROT", 0b000))
TRIG_BIT = 55
BUF_DEPTH = 64
RESP_OKAY, RESP_EXOKAY, RESP_SLVERR, RESP_DECERR = 0, 1, 2, 3
# Cycles a registered implementation may lag an event before its flag follows.
FLAG_LAG = 2
# Cycles the writer may take to issue a burst once every condition holds.
ISSUE_SLACK = 8
GUARD_BYTES = 64
GUARD_FILL = 0xA5


def block_stall_gen(rng, low_len, high_len, free_len):
    """Long stretches of ready low, then a short free window."""
    while True:
        for _ in range(rng.randint(low_len, high_len)):
            yield True
        for _ in range(free_len):
            yield False


def burst_limit(off, addr, size_eff):
    """limit = min(BURST_LEN, (ring_size - off)/8, (4096 - addr mod 4096)/8)."""
    return min(BURST_LEN, (size_eff - off) // 8, (4096 - addr % 4096) // 8)


def expected_split(base, size, count):
    """Burst lengths when records are always at least a full burst ahead and
    the remainder goes out at flush (independent of the design)."""
    base_eff, size_eff = base & ~7, size & ~7
    lens, off, left = [], 0, count
    while left:
        limit = burst_limit(off, base_eff + off, size_eff)
        length = min(limit, left)
        lens.append(length)
        left -= length
        off = (off + 8 * length) % size_eff
    return lens


class Burst:
    def __init__(self, index, addr, length, issue_cycle, first_rec):
        self.index = index
        self.addr = addr
        self.length = length
        self.issue_cycle = issue_cycle
        self.first_rec = first_rec
        self.aw_hs_cycle = None
        self.w_first_cycle = None
        self.w_done = 0
        self.b_cycle = None
        self.b_resp = None


class WriterBench:
    """Buffer model, AXI slave and per-cycle rule checks for one writer."""

    def __init__(self, dut, seed_name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed_name)
        self.cycle = 0
        self.inject = {}
        self.b_seen = 0
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk_i,
                               dut.rst_ni, reset_active_level=False, size=2**32)
        original_send = self.ram.b_channel.send

        async def send_with_injection(b_txn):
            # Bursts are answered in order (one ID), so a count names them.
            if self.b_seen in self.inject:
                b_txn.bresp = AxiResp(self.inject[self.b_seen])
            self.b_seen += 1
            await original_send(b_txn)

        self.ram.b_channel.send = send_with_injection
        self.covers = set()
        self.trig_model = TrigAddrModel()
        # Where the first record with its trigger bit falls, drawn apart from
        # the main sequence so that the other draws stay as they were.
        self.trig_rng = random.Random(seed_name + "-trigger")
        self.trig_index = None
        self.trig_checks = 0
        self.session_active = False
        self.errors_allowed_aw_after = []
        self._reset_session(0, 0, 0)

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    stalls = axi_stalls.stalls

    # ------------------------------------------------------------ session
    def _reset_session(self, base, size, timeout):
        self.base_eff = base & ~7 & 0xFFFFFFFF
        self.size_eff = size & ~7 & 0xFFFFFFFF
        self.flush_timeout = timeout
        self.records = []
        self.to_push = collections.deque()
        self.push_prob = 1.0
        self.wp = self.rp = self.cp = 0
        self.rd_data = None
        self.bursts = []
        self.beats = []          # (cycle, data, last)
        self.next_off = 0
        self.assigned = 0        # records covered by issued bursts
        self.responses = 0
        self.okay_acks = 0
        self.acked_bytes = 0
        self.exp_ptr = [self.base_eff]
        self.exp_wrap = [False]
        self.ok_ack_cycles = []
        self.err_cycle = None
        self.pending_commits = collections.deque()
        self.commits = []
        self.timer_ref = 0
        self.eligible_run = 0
        self.prev = None
        self.max_outstanding_seen = 0
        self.wp_hist = collections.deque(maxlen=8)
        self.started_cycle = None
        self.b_seen = 0
        self.inject = {}
        self.trig_lost_cycles = []   # cycles with trig_lost_i high in this session

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("start_i", "drain_i", "flush_i", "ring_base_i", "ring_size_i",
                     "flush_timeout_i", "avail_i", "rd_data_i", "trig_lost_i"):
            getattr(dut, name).value = 0
        cocotb.start_soon(Clock(dut.clk_i, 20, unit="ns").start(start_high=False))
        await ClockCycles(dut.clk_i, 4)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._cycle_loop())
        await ClockCycles(dut.clk_i, 2)

    async def start_session(self, base, size, timeout, inject=None, trig_index="random"):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        self._reset_session(base, size, timeout)
        if trig_index == "random":
            trig_index = None if self.trig_rng.random() < 0.2 else self.trig_rng.randrange(40)
        self.trig_index = trig_index
        self.inject = dict(inject or {})
        dut.ring_base_i.value = base
        dut.ring_size_i.value = size
        dut.flush_timeout_i.value = timeout
        dut.drain_i.value = 0
        dut.flush_i.value = 0
        dut.avail_i.value = 0
        dut.trig_lost_i.value = 0
        # Guard words around the ring catch writes outside it.
        self.ram.write((self.base_eff - GUARD_BYTES) % 2**32, bytes([GUARD_FILL] * GUARD_BYTES))
        self.ram.write((self.base_eff + self.size_eff) % 2**32, bytes([GUARD_FILL] * GUARD_BYTES))
        dut.start_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.start_i.value = 0
        self.started_cycle = self.cycle
        self.session_active = True
        await RisingEdge(dut.clk_i)
        dut.drain_i.value = 1

    async def pulse_trig_lost(self):
        """trig_lost_i high for one cycle (driven after a rising edge, as the
        controller's combinational output would be)."""
        await RisingEdge(self.dut.clk_i)
        self.dut.trig_lost_i.value = 1
        await RisingEdge(self.dut.clk_i)
        self.dut.trig_lost_i.value = 0

    def push(self, count, prob=1.0):
        for _ in range(count):
            # Index in the low half keeps a failing beat readable; the rest random.
            index = len(self.records) + len(self.to_push)
            rec = (self.rng.getrandbits(48) << 16) | index & 0xFFFF
            # No trigger bit before the trigger record, random after it.
            if self.trig_index is None or index < self.trig_index:
                rec &= ~(1 << TRIG_BIT)
            elif index == self.trig_index:
                rec |= 1 << TRIG_BIT
            self.to_push.append(rec)
        self.push_prob = prob

    async def wait_until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk_i)
        assert cond(), f"cycle {self.cycle}: watchdog, {what} not reached in {limit} cycles; {self.state()}"

    def state(self):
        bursts = [(b.addr, b.length, b.issue_cycle, b.aw_hs_cycle, b.w_done, b.b_cycle, b.b_resp)
                  for b in self.bursts[-4:]]
        return (f"wp {self.wp} rp {self.rp} cp {self.cp} assigned {self.assigned} beats {len(self.beats)}"
                f" idle_o {self.dut.idle_o.value} last bursts (addr, len, issue, aw, w, b, resp) {bursts}")

    async def flush_and_finish(self, limit=4000):
        await self.wait_until(lambda: not self.to_push, limit, "all records pushed")
        self.dut.flush_i.value = 1
        await self.wait_until(self.drained, limit, "flush complete")
        await ClockCycles(self.dut.clk_i, 4)
        self.dut.flush_i.value = 0
        self.dut.drain_i.value = 0
        await ClockCycles(self.dut.clk_i, 2)
        self.check_session_end()

    def drained(self):
        return (not self.to_push and self.cp == self.wp and int(self.dut.idle_o.value) == 1
                and all(b.b_cycle is not None for b in self.bursts))

    def outstanding(self):
        return sum(1 for b in self.bursts if b.b_cycle is None)

    # ------------------------------------------------------------ checks
    def check_session_end(self):
        assert self.err_cycle is None, "unexpected bus error"
        total = sum(b.length for b in self.bursts)
        assert total == len(self.records), (
            f"bursts carry {total} beats, {len(self.records)} records handed out")
        self.check_beats_complete()
        assert int(self.dut.wr_ptr_o.value) == self.exp_ptr[-1], (
            f"wr_ptr_o {int(self.dut.wr_ptr_o.value):#x} expected {self.exp_ptr[-1]:#x}")
        assert int(self.dut.wrap_o.value) == int(self.exp_wrap[-1]), "wrap_o at end"
        assert int(self.dut.bus_err_o.value) == 0, "bus_err_o without an error"
        self.check_memory(len(self.records))
        # Trigger address, independent of the model: the trigger record's place
        # in the ring, valid once its burst is acknowledged; none when the
        # controller reported the trigger record dropped (trig_lost_i) before
        # the first flagged beat went out.
        flagged = [cyc for cyc, data, _ in self.beats if (data >> TRIG_BIT) & 1]
        lost_first = any(not flagged or cyc < flagged[0] for cyc in self.trig_lost_cycles)
        if lost_first:
            assert int(self.dut.trig_addr_valid_o.value) == 0, \
                "trig_addr_valid_o set although the trigger record was dropped"
            assert int(self.dut.trig_addr_o.value) == 0, (
                f"trig_addr_o {int(self.dut.trig_addr_o.value):#x} although the trigger record "
                f"was dropped")
        elif self.trig_index is not None and self.trig_index < len(self.records):
            exp = self.base_eff + (8 * self.trig_index) % self.size_eff
            assert int(self.dut.trig_addr_valid_o.value) == 1, "trig_addr_valid_o low at the end"
            assert int(self.dut.trig_addr_o.value) == exp, (
                f"trig_addr_o {int(self.dut.trig_addr_o.value):#x}, trigger record {self.trig_index}"
                f" at {exp:#x}")
        else:
            assert int(self.dut.trig_addr_valid_o.value) == 0, "trig_addr_valid_o without a trigger record"
            assert int(self.dut.trig_addr_o.value) == 0
        self.log.info("session: %d records, bursts %s", len(self.records),
                      [b.length for b in self.bursts])

    def check_beats_complete(self):
        pos = 0
        for burst in self.bursts:
            for beat in range(burst.length):
                assert pos < len(self.beats), f"burst {burst.index}: beat {beat} missing"
                cycle, data, last = self.beats[pos]
                assert data == self.records[pos], (
                    f"cycle {cycle}: beat {pos} data {data:#x} expected {self.records[pos]:#x}")
                assert last == (beat == burst.length - 1), (
                    f"cycle {cycle}: burst {burst.index} beat {beat}/{burst.length} wlast={last}")
                pos += 1
        assert pos == len(self.beats), f"{len(self.beats) - pos} W beats beyond the issued bursts"

    def check_memory(self, written):
        words = self.size_eff // 8
        for index in range(max(0, written - words), written):
            addr = self.base_eff + (8 * index) % self.size_eff
            got = int.from_bytes(self.ram.read(addr, 8), "little")
            assert got == self.records[index], (
                f"memory {addr:#x}: {got:#x}, expected record {index} {self.records[index]:#x}")
        for addr in ((self.base_eff - GUARD_BYTES) % 2**32, self.base_eff + self.size_eff):
            guard = self.ram.read(addr, GUARD_BYTES)
            assert guard == bytes([GUARD_FILL] * GUARD_BYTES), f"write outside the ring near {addr:#x}"

    # ------------------------------------------------------------ per cycle
    SHORT = {"rd_en_o": "rd_en", "commit_o": "commit", "commit_len_o": "commit_len",
             "trig_addr_valid_o": "trig_addr_valid"}

    def _sample(self):
        dut = self.dut
        names = ("m_axi_awvalid", "m_axi_awready", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize",
                 "m_axi_awburst", "m_axi_awid", "m_axi_awlock", "m_axi_awcache", "m_axi_awprot",
                 "m_axi_wvalid", "m_axi_wready", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast",
                 "m_axi_bvalid", "m_axi_bready", "m_axi_bresp", "rd_en_o", "commit_o",
                 "commit_len_o", "wr_ptr_o", "bus_err_o", "wrap_o", "idle_o", "avail_i",
                 "drain_i", "flush_i", "start_i", "trig_addr_o", "trig_addr_valid_o",
                 "ring_base_i", "ring_size_i", "trig_lost_i")
        sample = {}
        for name in names:
            val = getattr(dut, name).value
            assert val.is_resolvable, f"cycle {self.cycle}: {name} is {val}"
            sample[self.SHORT.get(name, name.replace("m_axi_", ""))] = int(val)
        return sample

    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            sample = self._sample()
            self._check_trig_addr(sample)
            if self.session_active and sample["start_i"] == 0:
                self._check_cycle(sample)
            self._buffer_step(sample)
            self.prev = sample if self.session_active else None
            await RisingEdge(dut.clk_i)
            if self.rd_data is not None:
                dut.rd_data_i.value = self.rd_data
            dut.avail_i.value = self.wp - self.rp

    def _check_trig_addr(self, s):
        """trig_addr_o / trig_addr_valid_o in this cycle against the model (spec 8)."""
        if s["start_i"]:
            self.latched_size = s["ring_size_i"]
        expected = self.trig_model.step({
            "start": s["start_i"], "ring_base": s["ring_base_i"],
            "ring_size": getattr(self, "latched_size", 0),
            "w_hs": s["wvalid"] & s["wready"], "w_data": s["wdata"], "w_last": s["wlast"],
            "b_hs": s["bvalid"] & s["bready"], "b_resp": s["bresp"],
            "trig_lost": s["trig_lost_i"]})
        if s["trig_lost_i"] and self.session_active:
            self.trig_lost_cycles.append(self.cycle)
        got = (s["trig_addr_o"], s["trig_addr_valid"])
        want = (expected["trig_addr"], expected["trig_addr_valid"])
        assert got == want, (
            f"cycle {self.cycle}: trig_addr_o {got[0]:#x} valid {got[1]}, model {want[0]:#x} "
            f"valid {want[1]}")
        self.trig_checks += 1

    def _buffer_step(self, sample):
        if not self.session_active:
            return
        if sample["rd_en"]:
            assert sample["avail_i"] > 0, f"cycle {self.cycle}: rd_en_o with avail_i = 0"
            assert self.rp < self.wp
            self.rd_data = self.records[self.rp]
            self.rp += 1
        if sample["commit"]:
            assert self.pending_commits, f"cycle {self.cycle}: commit_o without an OKAY burst"
            burst = self.pending_commits.popleft()
            assert sample["commit_len"] == burst.length, (
                f"cycle {self.cycle}: commit_len {sample['commit_len']} for burst of {burst.length}")
            self.cp += sample["commit_len"]
            assert self.cp <= self.rp, f"cycle {self.cycle}: commit beyond the read pointer"
        if self.to_push and self.wp - self.cp < BUF_DEPTH and self.rng.random() < self.push_prob:
            self.records.append(self.to_push.popleft())
            self.wp += 1
        self.wp_hist.append(self.wp)

    def _check_cycle(self, s):
        cyc = self.cycle
        prev = self.prev
        # Fixed fields (spec 8).
        assert s["bready"] == 1, f"cycle {cyc}: BREADY low"
        if s["awvalid"]:
            assert (s["awsize"], s["awburst"], s["awid"], s["awlock"], s["awcache"], s["awprot"]) == \
                (3, 1, AW_ID, 0, AW_CACHE, AW_PROT), f"cycle {cyc}: AW fixed fields wrong {s}"
            if (AW_ID, AW_CACHE, AW_PROT) != (0, 0b0011, 0b000):
                self.cover("cp_axi_aw_attr")
        if s["wvalid"]:
            assert s["wstrb"] == 0xFF, f"cycle {cyc}: WSTRB {s['wstrb']:#x}"
        # Payload stable while VALID and not READY.
        if prev is not None:
            if prev["awvalid"] and not prev["awready"]:
                assert s["awvalid"], f"cycle {cyc}: AWVALID dropped before AWREADY"
                assert (s["awaddr"], s["awlen"]) == (prev["awaddr"], prev["awlen"]), \
                    f"cycle {cyc}: AW payload changed while stalled"
            if prev["wvalid"] and not prev["wready"]:
                assert s["wvalid"], f"cycle {cyc}: WVALID dropped before WREADY"
                assert (s["wdata"], s["wlast"]) == (prev["wdata"], prev["wlast"]), \
                    f"cycle {cyc}: W payload changed while stalled"
        # A new burst: AWVALID not continuing a stalled request.
        new_aw = s["awvalid"] and (prev is None or not prev["awvalid"] or prev["awready"])
        if new_aw:
            self._on_issue(s, prev)
        if s["awvalid"] and s["awready"]:
            pending = [b for b in self.bursts if b.aw_hs_cycle is None]
            pending[0].aw_hs_cycle = cyc
        if s["wvalid"] and s["wready"]:
            issued_beats = sum(b.length for b in self.bursts)
            assert len(self.beats) < issued_beats, f"cycle {cyc}: W beat before its AW was issued"
            self.beats.append((cyc, s["wdata"], s["wlast"]))
            pos = len(self.beats) - 1
            for burst in self.bursts:
                if burst.first_rec <= pos < burst.first_rec + burst.length:
                    burst.w_done += 1
                    if burst.w_first_cycle is None:
                        burst.w_first_cycle = cyc
                    assert s["wlast"] == (pos == burst.first_rec + burst.length - 1), \
                        f"cycle {cyc}: WLAST {s['wlast']} on beat {pos - burst.first_rec} of {burst.length}"
                    assert s["wdata"] == self.records[pos], \
                        f"cycle {cyc}: W beat {pos} {s['wdata']:#x} expected {self.records[pos]:#x}"
        if s["bvalid"] and s["bready"]:
            self._on_response(s)
        self._check_flags(s)
        self._check_liveness(s)

    def _on_issue(self, s, prev):
        cyc = self.cycle
        length = s["awlen"] + 1
        assert prev is None or prev["drain_i"], f"cycle {cyc}: burst issued without drain_i"
        if self.err_cycle is not None:
            assert cyc <= self.err_cycle + 1, f"cycle {cyc}: AW issued after the bus error at cycle {self.err_cycle}"
            self.log.info("cycle %d: AW issued in the cycle after the error response", cyc)
        assert self.size_eff >= 8, f"cycle {cyc}: burst issued with ring_size < 8"
        exp_addr = self.base_eff + self.next_off
        assert s["awaddr"] == exp_addr, f"cycle {cyc}: AWADDR {s['awaddr']:#x} expected {exp_addr:#x}"
        limit = burst_limit(self.next_off, exp_addr, self.size_eff)
        assert 1 <= length <= limit, f"cycle {cyc}: burst of {length} beats at {exp_addr:#x}, limit {limit}"
        assert (exp_addr % 4096) + 8 * length <= 4096, f"cycle {cyc}: burst crosses 4 KB"
        assert self.next_off + 8 * length <= self.size_eff, f"cycle {cyc}: burst crosses the ring end"
        unassigned = self.wp - self.assigned
        assert length <= unassigned, f"cycle {cyc}: burst of {length} with only {unassigned} records"
        if length < limit:
            flushing = prev is not None and prev["flush_i"]
            timed_out = self.timer_ref >= self.flush_timeout - FLAG_LAG
            assert flushing or timed_out, (
                f"cycle {cyc}: short burst {length}/{limit} without flush, timer {self.timer_ref}"
                f" of {self.flush_timeout}")
            # Every record that was there a few cycles ago must be in the burst.
            older = self.wp_hist[0] - self.assigned
            assert length >= min(limit, older), (
                f"cycle {cyc}: short burst of {length} while {older} records were waiting")
        to_4k = (4096 - exp_addr % 4096) // 8
        to_end = (self.size_eff - self.next_off) // 8
        if length == limit == to_4k < min(BURST_LEN, to_end):
            self.cover("cp_axi_split_4k")
        if length == limit == to_end < min(BURST_LEN, to_4k):
            self.cover("cp_axi_split_ring_end")
        burst = Burst(len(self.bursts), exp_addr, length, cyc, self.assigned)
        self.bursts.append(burst)
        self.assigned += length
        self.next_off = (self.next_off + 8 * length) % self.size_eff
        self.timer_ref = 0
        outstanding = sum(1 for b in self.bursts if b.b_cycle is None)
        assert outstanding <= MAX_OUTSTANDING, f"cycle {cyc}: {outstanding} bursts outstanding"
        self.max_outstanding_seen = max(self.max_outstanding_seen, outstanding)
        if outstanding == 2:
            self.cover("cp_axi_two_outstanding")

    def _on_response(self, s):
        cyc = self.cycle
        waiting = [b for b in self.bursts if b.b_cycle is None]
        assert waiting, f"cycle {cyc}: B response with nothing outstanding"
        burst = waiting[0]
        assert burst.w_done == burst.length, f"cycle {cyc}: B before all beats of burst {burst.index}"
        burst.b_cycle = cyc
        burst.b_resp = s["bresp"]
        if s["bresp"] in (RESP_SLVERR, RESP_DECERR):
            if self.err_cycle is None:
                self.err_cycle = cyc
                self.cover("cp_axi_err_halt")
                self.log.info("cycle %d: %s on burst %d", cyc,
                              "SLVERR" if s["bresp"] == RESP_SLVERR else "DECERR", burst.index)
        elif self.err_cycle is not None:
            # After an error the buffer may still free OKAY bursts; wr_ptr_o stays.
            self.pending_commits.append(burst)
        else:
            self.okay_acks += 1
            self.acked_bytes += 8 * burst.length
            self.exp_ptr.append(self.base_eff + self.acked_bytes % self.size_eff)
            self.exp_wrap.append(self.exp_wrap[-1] or self.acked_bytes % self.size_eff == 0)
            self.ok_ack_cycles.append(cyc)
            self.pending_commits.append(burst)

    def _check_flags(self, s):
        cyc = self.cycle
        # Acknowledged count now and FLAG_LAG cycles ago bound the legal value.
        recent = sum(1 for c in self.ok_ack_cycles if c >= cyc - FLAG_LAG)
        lo, hi = self.okay_acks - recent, self.okay_acks
        # An ack in this very cycle is not visible yet.
        if self.ok_ack_cycles and self.ok_ack_cycles[-1] == cyc:
            hi -= 1
        legal_ptr = {self.exp_ptr[k] for k in range(max(lo, 0), hi + 1)}
        assert s["wr_ptr_o"] in legal_ptr, (
            f"cycle {cyc}: wr_ptr_o {s['wr_ptr_o']:#x}, legal {sorted(hex(p) for p in legal_ptr)}")
        legal_wrap = {self.exp_wrap[k] for k in range(max(lo, 0), hi + 1)}
        assert bool(s["wrap_o"]) in legal_wrap, f"cycle {cyc}: wrap_o {s['wrap_o']}"
        if self.err_cycle is None or cyc <= self.err_cycle:
            assert s["bus_err_o"] == 0, f"cycle {cyc}: bus_err_o without an error"
        elif cyc > self.err_cycle + FLAG_LAG:
            assert s["bus_err_o"] == 1, f"cycle {cyc}: bus_err_o low after the error"
        # idle_o: nothing issued and unanswered (one cycle of lag either way).
        busy_sure = any(b.issue_cycle <= cyc - 1 and (b.b_cycle is None or b.b_cycle >= cyc)
                        for b in self.bursts)
        idle_sure = all(b.b_cycle is not None and b.b_cycle <= cyc - 2 for b in self.bursts) \
            and not s["awvalid"] and (self.prev is None or not self.prev["awvalid"])
        if busy_sure:
            assert s["idle_o"] == 0, f"cycle {cyc}: idle_o with a burst outstanding"
        nothing_to_issue = self.err_cycle is not None or self.wp == self.assigned \
            or (self.prev is not None and not self.prev["drain_i"] and not s["drain_i"])
        if idle_sure and nothing_to_issue:
            assert s["idle_o"] == 1, f"cycle {cyc}: idle_o low after every burst answered"

    def _check_liveness(self, s):
        cyc = self.cycle
        unassigned = self.wp - self.assigned
        # Counts every cycle with records waiting, so it never lags the
        # design's counter: short bursts are judged leniently.
        if unassigned > 0:
            self.timer_ref += 1
        else:
            self.timer_ref = 0
        if self.size_eff < 8:
            return
        limit = burst_limit(self.next_off, self.base_eff + self.next_off, self.size_eff)
        w_idle = all(b.w_done == b.length for b in self.bursts)
        eligible = (s["drain_i"] and self.err_cycle is None and unassigned > 0 and w_idle
                    and self.outstanding() < MAX_OUTSTANDING and not s["awvalid"]
                    and (unassigned >= limit or s["flush_i"] or self.timer_ref > self.flush_timeout))
        self.eligible_run = self.eligible_run + 1 if eligible else 0
        assert self.eligible_run <= ISSUE_SLACK, (
            f"cycle {cyc}: no burst issued for {self.eligible_run} cycles with {unassigned} records"
            f" (limit {limit}, flush {s['flush_i']}, timer {self.timer_ref})")


async def make_bench(dut, seed_name):
    bench = WriterBench(dut, seed_name)
    await bench.reset()
    return bench


@cocotb.test()
async def test_full_bursts_and_flush(dut):
    """Full bursts while avail >= limit, one short burst at flush.
    Cover points: none (baseline for cp_axi_*)."""
    bench = await make_bench(dut, "axi-writer-full-bursts")
    await bench.start_session(0x0001_0000, 0x400, 0xFFFF)
    bench.push(100)
    await bench.flush_and_finish()
    assert [b.length for b in bench.bursts] == expected_split(0x0001_0000, 0x400, 100)


@cocotb.test()
async def test_split_ring_end_and_4k(dut):
    """Bursts split at a 4 KB boundary and at the ring end, with ring wraps
    and random AW/W/B stalls. Cover points: cp_axi_split_4k, cp_axi_split_ring_end."""
    bench = await make_bench(dut, "axi-writer-split")
    rng = bench.rng
    # Ring starts 11 words below a 4 KB boundary and is 53 words long.
    base, size = 0x0002_0FA8, 53 * 8
    bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), stall_gen(rng, 0.3))
    await bench.start_session(base, size, 0xFFFF)
    bench.push(230, prob=0.8)
    await bench.flush_and_finish(limit=8000)
    assert [b.length for b in bench.bursts] == expected_split(base, size, 230)
    assert int(dut.wrap_o.value) == 1
    assert "cp_axi_split_4k" in bench.covers and "cp_axi_split_ring_end" in bench.covers
    # Low address bits of base and size are ignored (spec 2.2).
    await bench.start_session(0x0003_0FFD, 0x10F, 0xFFFF)
    bench.push(70)
    await bench.flush_and_finish()
    assert [b.length for b in bench.bursts] == expected_split(0x0003_0FF8, 0x108, 70)


@cocotb.test()
async def test_flush_timeout(dut):
    """Short bursts after flush_timeout cycles with records waiting, and at
    once with flush_timeout = 0."""
    bench = await make_bench(dut, "axi-writer-timeout")
    timeout = 20
    await bench.start_session(0x0004_0000, 0x800, timeout)
    for clump in (5, 3, 20, 1, 9):
        first = len(bench.records) + len(bench.to_push)
        bench.push(clump)
        await bench.wait_until(lambda: bench.assigned >= first + clump, 400, "timeout burst")
        await ClockCycles(dut.clk_i, 10)
    lens = [b.length for b in bench.bursts]
    exp = []
    for clump in (5, 3, 20, 1, 9):
        exp += [BURST_LEN] * (clump // BURST_LEN) + ([clump % BURST_LEN] if clump % BURST_LEN else [])
    assert lens == exp, f"burst lengths {lens}, expected {exp}"
    await bench.flush_and_finish()
    # Timing of the timeout: push one record, count cycles to its burst.
    await bench.start_session(0x0004_0000, 0x800, timeout)
    await ClockCycles(dut.clk_i, 5)
    push_cycle = bench.cycle
    bench.push(1)
    await bench.wait_until(lambda: bench.bursts, 200, "single-record burst")
    waited = bench.bursts[0].issue_cycle - push_cycle
    dut._log.info("flush_timeout %d: short burst %d cycles after the push", timeout, waited)
    assert timeout <= waited <= timeout + 6, f"short burst after {waited} cycles, timeout {timeout}"
    await bench.flush_and_finish()
    # flush_timeout = 0: every record goes out at once.
    await bench.start_session(0x0004_0000, 0x800, 0)
    bench.push(12, prob=0.1)
    await bench.wait_until(lambda: not bench.to_push, 2000, "slow pushes")
    await ClockCycles(dut.clk_i, 20)
    assert bench.assigned == 12, "records left waiting with flush_timeout = 0"
    await bench.flush_and_finish()


@cocotb.test()
async def test_two_outstanding(dut):
    """B responses held back: bursts overlap up to MAX_OUTSTANDING, never more.
    Cover points: cp_axi_two_outstanding."""
    bench = await make_bench(dut, "axi-writer-outstanding")
    bench.stalls(b=block_stall_gen(bench.rng, 30, 60, 1))
    await bench.start_session(0x0005_0000, 0x1000, 0xFFFF)
    bench.push(160)
    await bench.flush_and_finish(limit=10000)
    assert bench.max_outstanding_seen == MAX_OUTSTANDING, (
        f"at most {bench.max_outstanding_seen} bursts outstanding, MAX_OUTSTANDING {MAX_OUTSTANDING}")


@cocotb.test()
async def test_w_without_awready(dut):
    """W beats go out while AWREADY is held low (spec 8)."""
    bench = await make_bench(dut, "axi-writer-w-first")
    # Let the slave queue a whole burst of W beats ahead of its AW.
    bench.ram.w_channel.queue_occupancy_limit = 4 * BURST_LEN
    bench.stalls(aw=block_stall_gen(bench.rng, 40, 40, 1))
    await bench.start_session(0x0006_0000, 0x800, 0xFFFF)
    bench.push(4 * BURST_LEN)
    await bench.flush_and_finish(limit=10000)
    early = [b for b in bench.bursts if b.w_first_cycle is not None and b.w_first_cycle < b.aw_hs_cycle]
    assert early, "no burst sent a W beat before its AW handshake"
    for burst in bench.bursts:
        if burst.aw_hs_cycle - burst.issue_cycle >= 20:
            assert burst.w_first_cycle < burst.aw_hs_cycle, (
                f"burst {burst.index}: W waited for AWREADY (AW {burst.issue_cycle}..{burst.aw_hs_cycle},"
                f" first W {burst.w_first_cycle})")


async def error_session(bench, resp, bad_burst):
    dut = bench.dut
    bench.stalls(b=block_stall_gen(bench.rng, 10, 20, 1), w=stall_gen(bench.rng, 0.2))
    await bench.start_session(0x0007_0000, 0x200, 0xFFFF, inject={bad_burst: resp})
    bench.push(60)
    await bench.wait_until(lambda: bench.err_cycle is not None, 4000, "error response")
    # drain_i stays high: the writer itself must refuse new bursts.
    await ClockCycles(dut.clk_i, 60)
    await bench.wait_until(lambda: all(b.b_cycle is not None for b in bench.bursts), 2000,
                           "issued bursts answered")
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.bus_err_o.value) == 1
    assert int(dut.idle_o.value) == 1, "writer not idle after the issued bursts completed"
    bench.check_beats_complete()
    assert all(b.b_cycle is not None for b in bench.bursts)
    after = [b for b in bench.bursts if b.issue_cycle > bench.err_cycle]
    assert len(after) <= 1 and all(b.issue_cycle == bench.err_cycle + 1 for b in after)
    frozen = bench.exp_ptr[-1]
    assert int(dut.wr_ptr_o.value) == frozen, (
        f"wr_ptr_o {int(dut.wr_ptr_o.value):#x}, frozen value {frozen:#x}")
    dut.drain_i.value = 0
    await ClockCycles(dut.clk_i, 4)
    dut._log.info("error halt: %d bursts issued, error on burst %d, wr_ptr %#x",
                  len(bench.bursts), bad_burst, frozen)
    bench.stalls()


@cocotb.test()
async def test_error_halt(dut):
    """SLVERR and DECERR: bus_err_o, wr_ptr_o frozen, no new AW, issued bursts
    complete; a new start clears the flag and runs clean.
    Cover points: cp_axi_err_halt."""
    bench = await make_bench(dut, "axi-writer-error")
    for resp, bad in ((RESP_SLVERR, 1), (RESP_DECERR, 2), (RESP_SLVERR, 0)):
        await error_session(bench, resp, bad)
        await bench.start_session(0x0008_0000, 0x100, 0xFFFF)
        await ClockCycles(dut.clk_i, 3)
        assert int(dut.bus_err_o.value) == 0, "start did not clear bus_err_o"
        assert int(dut.wr_ptr_o.value) == 0x0008_0000, "start did not load wr_ptr_o"
        bench.push(50)
        await bench.flush_and_finish()


@cocotb.test()
async def test_small_ring_never_issues(dut):
    """ring_size below 8 bytes: no burst at all; 8 bytes: one-beat bursts."""
    bench = await make_bench(dut, "axi-writer-small-ring")
    for size in (0, 4, 7):
        await bench.start_session(0x0009_0000, size, 0)
        bench.push(40)
        await ClockCycles(dut.clk_i, 100)
        dut.flush_i.value = 1
        await ClockCycles(dut.clk_i, 100)
        assert not bench.bursts, f"ring_size {size}: {len(bench.bursts)} bursts issued"
        assert int(dut.idle_o.value) == 1
        dut.flush_i.value = 0
        dut.drain_i.value = 0
        await ClockCycles(dut.clk_i, 2)
    await bench.start_session(0x0009_0000, 8, 0xFFFF)
    bench.push(10)
    await bench.flush_and_finish()
    assert [b.length for b in bench.bursts] == [1] * 10
    assert int(dut.wrap_o.value) == 1


@cocotb.test()
async def test_random_sessions(dut):
    """Random rings, timeouts, push rates and stalls, checked every cycle.
    Cover points: cp_axi_split_ring_end, cp_axi_split_4k, cp_axi_two_outstanding."""
    bench = await make_bench(dut, "axi-writer-random")
    rng = bench.rng
    for session in range(8):
        base = (rng.randrange(0, 2**20) * 8) | 0x0010_0000
        size = rng.choice([8, 16, 40, 128 * 8, rng.randrange(1, 600) * 8])
        timeout = rng.choice([0, 1, 5, 30, 0xFFFF])
        bench.stalls(stall_gen(rng, rng.random() * 0.5), stall_gen(rng, rng.random() * 0.5),
                     stall_gen(rng, rng.random() * 0.7))
        await bench.start_session(base, size, timeout)
        bench.push(rng.randrange(1, 300), prob=rng.choice([1.0, 0.5, 0.1]))
        await bench.flush_and_finish(limit=20000)
        dut._log.info("random session %d: base %#x size %d timeout %d: %d bursts", session,
                      base, size, timeout, len(bench.bursts))
    bench.stalls()


@cocotb.test()
async def test_trigger_address(dut):
    """Trigger address (spec 8) against the model every cycle and against the
    record's ring position at the end: trigger record before and after ring wraps,
    on the last word of the ring and on the first word after the wrap, in the first
    beat, none at all; an error response on the trigger record's burst or an earlier
    one (never valid), EXOKAY and a later error (valid holds); a new start clears
    both; reset in operation. Cover points: cp_trig_addr_wrap, cp_trig_addr_err."""
    bench = await make_bench(dut, "axi-writer-trigger-address")
    rng = bench.rng
    words = 21
    base, size = 0x0011_0FC0, words * 8          # crosses a 4 KB boundary too
    for trig_index in (0, 5, words - 1, words, words + 3, 3 * words - 1, 3 * words, None):
        bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), stall_gen(rng, 0.3))
        await bench.start_session(base, size, rng.choice([0, 7, 0xFFFF]), trig_index=trig_index)
        bench.push(4 * words, prob=rng.choice([1.0, 0.4]))
        await bench.flush_and_finish(limit=20000)
        if trig_index is not None and trig_index % words in (0, words - 1) and trig_index:
            bench.cover("cp_trig_addr_wrap")
    # EXOKAY commits like OKAY.
    await bench.start_session(base, size, 0xFFFF, inject={0: AxiResp.EXOKAY, 1: AxiResp.EXOKAY},
                              trig_index=3)
    bench.push(30)
    await bench.flush_and_finish()
    # Error responses: on the trigger record's burst, on an earlier one, on a later one.
    for bad_burst, trig_index, valid in ((1, 20, 0), (0, 40, 0), (3, 2, 1)):
        bench.stalls(b=block_stall_gen(rng, 10, 20, 1))
        await bench.start_session(0x0012_0000, 0x400, 0xFFFF, inject={bad_burst: RESP_SLVERR},
                                  trig_index=trig_index)
        bench.push(80)
        await bench.wait_until(lambda: bench.err_cycle is not None, 4000, "error response")
        await bench.wait_until(lambda: all(b.b_cycle is not None for b in bench.bursts), 2000,
                               "issued bursts answered")
        await ClockCycles(dut.clk_i, 4)
        assert int(dut.trig_addr_valid_o.value) == valid, (
            f"error on burst {bad_burst}, trigger record {trig_index}: trig_addr_valid_o "
            f"{int(dut.trig_addr_valid_o.value)}")
        if valid:
            assert int(dut.trig_addr_o.value) == 0x0012_0000 + 8 * trig_index
        dut.drain_i.value = 0
        await ClockCycles(dut.clk_i, 4)
        bench.stalls()
        bench.cover("cp_trig_addr_err")
    # A new start clears both.
    await bench.start_session(0x0013_0000, 0x400, 0xFFFF, trig_index=None)
    await ClockCycles(dut.clk_i, 3)
    assert int(dut.trig_addr_valid_o.value) == 0 and int(dut.trig_addr_o.value) == 0
    bench.push(10)
    await bench.flush_and_finish()
    # Reset in operation with the trigger address valid: both clear at once.
    await bench.start_session(0x0014_0000, 0x400, 0, trig_index=1)
    bench.push(40)
    await bench.wait_until(lambda: int(dut.trig_addr_valid_o.value) == 1, 4000, "trigger address")
    bench.session_active = False
    dut.rst_ni.value = 0
    await Timer(2, unit="ns")
    assert int(dut.trig_addr_valid_o.value) == 0 and int(dut.trig_addr_o.value) == 0
    bench.to_push.clear()
    bench.trig_model.reset()
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 3)
    bench.cover("cp_reset_in_operation")
    await bench.start_session(0x0015_0000, 0x400, 0, trig_index=7)
    bench.push(30)
    await bench.flush_and_finish()
    dut._log.info("trigger address: %d cycles checked against the model", bench.trig_checks)


@cocotb.test()
async def test_trigger_record_lost(dut):
    """trig_lost_i (spec 8): the controller reports the trigger record dropped for a
    full buffer, so trig_found sets with no address; a flagged beat sent later, in the
    same burst train or after a ring wrap, is not the trigger record: trig_addr_o stays
    0 and trig_addr_valid_o low for the capture, against the model every cycle. The
    report before any record, with records before the flagged one on the bus, and none
    at all in a session without a flagged record; after the trigger address was found
    it changes nothing; a new start clears it (the next capture finds its trigger
    record). Cover points: none."""
    bench = await make_bench(dut, "axi-writer-trigger-lost")
    rng = bench.rng
    words = 13
    base, size = 0x0016_0FD0, words * 8          # crosses a 4 KB boundary
    # (trigger record index, beats on the bus before trig_lost_i; None: before any push)
    for trig_index, beats_before in ((0, None), (4, None), (20, 6), (words + 2, words - 1),
                                     (None, None)):
        bench.stalls(stall_gen(rng, 0.3), stall_gen(rng, 0.3), stall_gen(rng, 0.3))
        await bench.start_session(base, size, rng.choice([0, 5, 0xFFFF]), trig_index=trig_index)
        if beats_before is None:
            await bench.pulse_trig_lost()
            bench.push(3 * words, prob=rng.choice([1.0, 0.5]))
        else:
            bench.push(3 * words, prob=rng.choice([1.0, 0.5]))
            await bench.wait_until(lambda: len(bench.beats) >= beats_before, 4000,
                                   f"{beats_before} beats")
            assert not any((d >> TRIG_BIT) & 1 for _, d, _ in bench.beats), \
                "stimulus: a flagged beat went out before trig_lost_i"
            await bench.pulse_trig_lost()
        await bench.flush_and_finish(limit=20000)
        flagged = [d for _, d, _ in bench.beats if (d >> TRIG_BIT) & 1]
        assert trig_index is None or flagged, "no flagged beat went out: case not exercised"
        assert int(dut.trig_addr_valid_o.value) == 0 and int(dut.trig_addr_o.value) == 0
        dut._log.info("trigger record %s lost: %d flagged beats sent later, no address",
                      trig_index, len(flagged))
    # After the address was found: trig_lost_i changes nothing.
    await bench.start_session(base, size, 0, trig_index=2)
    bench.push(2 * words)
    await bench.wait_until(lambda: int(dut.trig_addr_valid_o.value) == 1, 4000, "trigger address")
    await bench.pulse_trig_lost()
    await bench.flush_and_finish()
    assert int(dut.trig_addr_valid_o.value) == 1 and int(dut.trig_addr_o.value) == base + 16
    # A new start clears the lost state: the next capture finds its trigger record.
    await bench.start_session(base, size, 0, trig_index=None)
    await bench.pulse_trig_lost()
    bench.push(5)
    await bench.flush_and_finish()
    await bench.start_session(base, size, 0xFFFF, trig_index=9)
    bench.push(2 * words)
    await bench.flush_and_finish()
    assert int(dut.trig_addr_valid_o.value) == 1 and int(dut.trig_addr_o.value) == base + 72
    bench.stalls()
