"""Shared bench for the odeon_a429 top-level tests: the line driver's
waveforms (a429_line.py) played on the harness's raw hi/lo inputs, recording
of every input change and output edge by cycle, memory (AxiRamWrite with
stalls and error injection), the model chain (model/a429_model.py) and the
driver's own words as the independent check of the items in memory.
"""
import ast
import bisect
import itertools
import os
import random
from types import SimpleNamespace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.constants import AxiResp

import a429_line
from common import axi_stalls
from model import a429_model
from model.a429_model import ChCfg, Data, Head, rec_str
from model.ot_types import GlbCfg

PERIOD_NS = 20
PERIOD_PS = PERIOD_NS * 1000
PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
N_CH = int(PARAMS.get("N_CH", a429_model.N_CH_DEFAULT))
PRE_DEPTH = int(PARAMS.get("PRE_DEPTH", 32))
BURST_LEN = int(PARAMS.get("BURST_LEN", 16))
RESP_SLVERR, RESP_DECERR = 2, 3
# Input changes land this far past a whole ns: rising clock edges fall on
# whole ns, so no change is sampled in a race.
EVENT_OFFSET_PS = 500


def build_dir():
    module = os.environ.get("COCOTB_TEST_MODULES", "a429").split(",")[0]
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build_root = os.environ.get("OT_BUILD_DIR", os.path.join(root, "build"))
    path = os.path.join(build_root, "test", f"{module}.{variant}")
    os.makedirs(path, exist_ok=True)
    return path


class A429Bench:
    def __init__(self, dut, seed_name, watch_b=False):
        """watch_b: record every B handshake (a per-cycle watcher, for the
        tests whose memory stalls long enough to fill the buffer)."""
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed_name)
        self.watch_b = watch_b
        self.covers = set()
        self.t_release = None
        self.hi = self.lo = 0
        self.line_events = []      # (time ps, hi vector, lo vector)
        self.trig_events = []
        self.bus_err_events = []
        self.arm_log = []          # (cycle, value)
        self.apply_log = []        # (cycle, [ChCfg], GlbCfg)
        self.inject = {}
        self.b_seen = 0
        self.ram = None
        self.b_trace = []
        self.b_events = []
        self._aw_lens = []

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    # ------------------------------------------------------------ set-up
    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        self.hi = self.lo = 0
        dut.hi_i.value = 0
        dut.lo_i.value = 0
        dut.ch_cfg_i.value = a429_model.pack_ch_flat([])
        dut.glb_cfg_i.value = GlbCfg().pack()
        dut.cfg_apply_i.value = 0
        dut.arm_i.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bid.value = 0
        dut.m_axi_bresp.value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        self.ram = AxiRamWrite(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                               reset_active_level=False, size=2**32)
        original_send = self.ram.b_channel.send

        async def send_with_injection(b_txn):
            if self.b_seen in self.inject:
                b_txn.bresp = AxiResp(self.inject[self.b_seen])
                self.log.info("injecting %s on burst %d", AxiResp(self.inject[self.b_seen]).name,
                              self.b_seen)
            self.b_trace.append(int(b_txn.bresp))
            self.b_seen += 1
            await original_send(b_txn)

        self.ram.b_channel.send = send_with_injection
        self.ram.log.setLevel("WARNING")
        await ClockCycles(dut.clk_i, reset_cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.t_release = get_sim_time("ps")
        self.line_events.append((self.t_release, self.hi, self.lo))
        cocotb.start_soon(self._record(dut.trig_o, self.trig_events))
        cocotb.start_soon(self._record(dut.bus_err_o, self.bus_err_events))
        if self.watch_b:
            cocotb.start_soon(self._watch_handshakes())
        await ClockCycles(dut.clk_i, 2)

    async def _watch_handshakes(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._aw_lens.append(int(dut.m_axi_awlen.value) + 1)
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                beats = self._aw_lens.pop(0) if self._aw_lens else None
                self.b_events.append((self.cycle_now(), beats, int(dut.m_axi_bresp.value)))

    def okay_freed(self):
        """(freed(n), change cycles): buffer entries freed by OKAY responses
        by the start of cycle n (a response taken at the end of cycle c frees
        its entries from c + 1)."""
        assert self.watch_b, "bench: okay_freed needs watch_b"
        okay = [(c, beats) for c, beats, resp in self.b_events if resp in (0, 1)]
        assert all(beats is not None for _, beats in okay), "bench: a B response with no AW"
        cycles = [c + 1 for c, _ in okay]
        totals = list(itertools.accumulate(beats for _, beats in okay))

        def freed(n):
            count = bisect.bisect_right(cycles, n)
            return totals[count - 1] if count else 0
        return freed, sorted(set(cycles))

    async def _record(self, signal, events):
        while True:
            events.append((get_sim_time("ps"), int(signal.value)))
            await signal.value_change

    async def reset_in_operation(self, cycles=4, at_ps=7000):
        """Assert rst_ni between edges, hold, release on a falling edge; the
        model segment restarts there."""
        dut = self.dut
        await Timer(at_ps, unit="ps")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.arm_i.value = 0
        dut.cfg_apply_i.value = 0
        dut.rst_ni.value = 1
        self.t_release = get_sim_time("ps")
        self.line_events = [(self.t_release, self.hi, self.lo)]
        self.arm_log = []
        self.apply_log = []
        self.b_seen = 0
        self.b_trace = []
        self.b_events = []
        self._aw_lens = []
        await ClockCycles(dut.clk_i, 2)

    stalls = axi_stalls.stalls
    random_stalls = axi_stalls.random_stalls

    # ------------------------------------------------------------ cycles
    def now_ns(self):
        return get_sim_time("ns")

    def input_cycle(self, t_ps):
        return int(t_ps - self.t_release) // PERIOD_PS

    def out_cycle(self, t_ps):
        return int(t_ps - self.t_release - PERIOD_PS // 2) // PERIOD_PS + 1

    def sample_cycle(self, t_ps):
        """Cycle at whose end a raw change at t_ps is first sampled."""
        return int(t_ps - self.t_release - PERIOD_PS // 2) // PERIOD_PS + 1

    def last_arm(self, chain):
        """The cycle of the last arm the bench set, checked against the
        model chain's reading of it."""
        arm = [cycle for cycle, value in self.arm_log if value][-1]
        assert chain.arms[-1] == arm, f"bench: arm in cycle {chain.arms[-1]}, set in {arm}"
        return arm

    def ts_of(self, t_ns, arm):
        """The timestamp of a word whose first level change is driven at
        t_ns: the time base is 0 in the cycle after the arm (doc/spec.rst
        7.2), and a word names the cycle at whose end its first change was
        sampled (doc/odeon_a429.rst 4.5)."""
        return self.sample_cycle(self.pin_ps(t_ns)) - arm - 1

    def cycle_now(self):
        return self.input_cycle(get_sim_time("ps"))

    def pin_ps(self, t_ns):
        """When the player drives a change the driver placed at t_ns."""
        return int(t_ns) * 1000 + EVENT_OFFSET_PS

    # ------------------------------------------------------------ stimulus
    async def apply(self, chans, glb):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.ch_cfg_i.value = a429_model.pack_ch_flat(chans)
        dut.glb_cfg_i.value = glb.pack()
        dut.cfg_apply_i.value = 1
        self.apply_log.append((self.cycle_now(), [c.copy() for c in chans],
                               GlbCfg(**vars(glb))))
        await FallingEdge(dut.clk_i)
        dut.cfg_apply_i.value = 0

    async def set_arm(self, value):
        await FallingEdge(self.dut.clk_i)
        self.dut.arm_i.value = value
        self.arm_log.append((self.cycle_now(), value))

    def lines(self, lead_ns=1000, n_ch=None):
        """One a429_line.Line per channel, starting lead_ns from now."""
        t0 = int(self.now_ns()) + lead_ns
        return [a429_line.Line(ch, t0, random.Random(self.rng.random()))
                for ch in range(N_CH if n_ch is None else n_ch)]

    async def play(self, lines):
        """Drive the lines' changes on hi_i/lo_i, each half a ns past its whole ns."""
        others = [c for c in range(N_CH) if c not in {line.channel for line in lines}]
        keep = sum(1 << c for c in others)
        changes = a429_line.vector_changes(lines, N_CH, self.hi & ~keep, self.lo & ~keep)

        def changed(t_ps, hi, lo):
            hi = (hi & ~keep) | (self.hi & keep)
            lo = (lo & ~keep) | (self.lo & keep)
            self.hi, self.lo = hi, lo
            self.line_events.append((t_ps, hi, lo))
        handles = _Masked(self.dut.hi_i, self, keep, "hi"), _Masked(self.dut.lo_i, self, keep, "lo")
        await a429_line.play(changes, handles[0], handles[1], EVENT_OFFSET_PS, changed)
        end = max(line.t for line in lines) * 1000 + EVENT_OFFSET_PS
        now = get_sim_time("ps")
        if end > now:
            await Timer(end - now, unit="ps")

    async def wait_for(self, cond, max_cycles, what):
        for _ in range(max_cycles):
            if cond():
                return
            await RisingEdge(self.dut.clk_i)
        assert cond(), \
            f"cycle {self.cycle_now()}: watchdog, {what} not reached in {max_cycles} cycles"

    async def disarm_and_drain(self, max_cycles=400000):
        await self.set_arm(0)
        await ClockCycles(self.dut.clk_i, 2)
        await self.wait_for(lambda: int(self.dut.busy_o.value) == 0, max_cycles, "busy_o low")
        await ClockCycles(self.dut.clk_i, 4)

    # ------------------------------------------------------------ prediction
    def raw_changes(self):
        """[(sample cycle, hi, lo)] of the current reset segment; the level
        at the release as sampled by edge 1 (cycle 0)."""
        out = []
        for t, hi, lo in self.line_events:
            s = 0 if t <= self.t_release else self.sample_cycle(t)
            assert t <= self.t_release or (t - self.t_release - PERIOD_PS // 2) % PERIOD_PS, \
                "bench: an input changed exactly on a rising edge"
            if out and out[-1][0] == s:
                out[-1] = (s, hi, lo)
            else:
                out.append((s, hi, lo))
        return out

    def change_list(self, events, end_cycle):
        """[(cycle, value)] of a flop output from its recorded changes."""
        marks = []
        for t, value in events:
            cycle = max(self.out_cycle(t), 0) if t > self.t_release else 0
            if cycle > end_cycle:
                break
            if marks and marks[-1][0] == cycle:
                marks[-1] = (cycle, value)
            else:
                marks.append((cycle, value))
        out = []
        for cycle, value in marks:
            if not out or out[-1][1] != value:
                out.append((cycle, value))
        if not out or out[0][0] != 0:
            out.insert(0, (0, 0))
        return out

    def predict(self, end_cycle=None, freed=None, bus_err_from_design=False, jump=True):
        end_cycle = end_cycle or self.cycle_now()
        applies = {cycle: (chans, glb) for cycle, chans, glb in self.apply_log}
        bus_err = self.change_list(self.bus_err_events, end_cycle) if bus_err_from_design \
            else ()
        freed_fn, points = (freed if freed is not None else (None, ()))
        chain = a429_model.A429Chain(N_CH, PRE_DEPTH)
        chain.run(self.raw_changes(), applies, self.arm_log, end_cycle, freed=freed_fn,
                  freed_points=points, bus_err=bus_err, jump=jump)
        chain.end_cycle = end_cycle
        chain.sessions = a429_model.sessions_of(chain)
        assert not chain.overruns, f"model: a held word overrun {chain.overruns[:3]}"
        return chain

    # ------------------------------------------------------------ checks
    def memory_records(self, base, size, wr_ptr, wrapped):
        base, size = base & ~7, size & ~7
        words = size // 8
        ptr_words = (wr_ptr - base) // 8
        order = list(range(ptr_words, words)) + list(range(ptr_words)) if wrapped \
            else list(range(ptr_words))
        return [int.from_bytes(self.ram.read(base + 8 * i, 8), "little") for i in order]

    def clear_memory(self, base, size):
        self.ram.write(base & ~7, bytes(size & ~7))

    def check_session(self, session, glb, expect_ovf=0, expect_bus_err=0):
        """Memory up to wr_ptr_o (wrap considered) equals the prediction."""
        dut = self.dut
        base, size = glb.ring_base & ~7, glb.ring_size & ~7
        words = size // 8
        wr_ptr = int(dut.wr_ptr_o.value)
        wrapped = int(dut.wrap_o.value)
        expected = session.expected
        exp_wrapped = len(expected) >= words
        exp_ptr = base + 8 * (len(expected) % words)
        got = self.memory_records(base, size, wr_ptr, wrapped)
        exp_mem = expected[-words:] if exp_wrapped else expected
        if got != exp_mem:
            self.report_mismatch(got, exp_mem)
        assert got == exp_mem, "memory does not match the model's records"
        assert wrapped == int(exp_wrapped), f"wrap_o {wrapped}, expected {int(exp_wrapped)}"
        assert wr_ptr == exp_ptr, f"wr_ptr_o {wr_ptr:#x}, expected {exp_ptr:#x}"
        assert int(dut.ovf_o.value) == expect_ovf, \
            f"ovf_o {int(dut.ovf_o.value)}, expected {expect_ovf}"
        assert int(dut.bus_err_o.value) == expect_bus_err, "bus_err_o"
        check_items(got)
        self.log.info("session at cycle %d: %d records in memory (%d pre-trigger)",
                      session.arm_cycle, len(got), len(session.retained))
        return got

    def report_mismatch(self, got, exp):
        self.log.error("memory: %d records, model: %d", len(got), len(exp))
        shown = 0
        for index, (g, e) in enumerate(zip(got, exp)):
            if g != e:
                self.log.error("record %d: memory %s / model %s", index, rec_str(g),
                               rec_str(e))
                shown += 1
                if shown >= 6:
                    break

    def check_axi(self):
        violations = int(self.dut.axi_violations_o.value)
        assert violations == 0, f"{violations} AXI protocol violations (see the simulator log)"

    def check_trig(self, chain, first=0, last=None):
        """trig_o equals the model in every cycle from first to last."""
        last = chain.end_cycle if last is None else last
        observed = self.change_list(self.trig_events, last)

        def level(changes, n):
            value = 0
            for cycle, v in changes:
                if cycle > n:
                    break
                value = v
            return value

        def window(changes):
            return [(c, v) for c, v in changes if first < c <= last]
        exp = window(chain.trig)
        got = window(observed)
        assert level(observed, first) == level(chain.trig, first) and got == exp, \
            (f"trig_o changes {got[:8]} (at cycle {first}: {level(observed, first)}), "
             f"model {exp[:8]} (at cycle {first}: {level(chain.trig, first)})")
        return observed


class _Masked:
    """A vector handle that leaves the channels no line of this play drives."""

    def __init__(self, handle, bench, keep, which):
        self.handle, self.bench, self.keep, self.which = handle, bench, keep, which

    @property
    def value(self):
        return self.handle.value

    @value.setter
    def value(self, vector):
        own = self.bench.hi if self.which == "hi" else self.bench.lo
        self.handle.value = (vector & ~self.keep) | (own & self.keep)


def split(records):
    """(head, data) pairs of memory's records, in order; asserts the item
    framing (a head with item_cont 1, then a data record with item_cont 0)."""
    assert len(records) % 2 == 0, f"memory holds {len(records)} records: an item is split"
    pairs = []
    for index in range(0, len(records), 2):
        head, data = records[index], records[index + 1]
        pairs.append((Head.unpack(head), Data.unpack(data), head, data))
    return pairs


def check_items(records):
    """Items never split: head (item_cont 1), data record (item_cont 0,
    trigger and lost fields 0), reserved bits 0; the data record's label is
    the octal-order label of its word."""
    for index, (head, data, raw_head, raw_data) in enumerate(split(records)):
        assert head.item_cont == 1, f"item {index}: head without item_cont ({rec_str(raw_head)})"
        assert data.item_cont == 0, f"item {index}: data record with item_cont"
        assert (raw_data >> 55) & 1 == 0 and (raw_data >> 56) & 1 == 0 \
            and (raw_data >> 58) & 7 == 0, f"item {index}: common fields on a data record"
        assert raw_head & a429_model.HEAD_RESERVED == 0, f"item {index}: head reserved bits"
        assert raw_data & a429_model.DATA_RESERVED == 0, f"item {index}: data reserved bits"
        assert data.label == a429_model.label_of(data.word), f"item {index}: label field"
        assert data.word >> data.count == 0 if data.count < 32 else True, \
            f"item {index}: bits above the count are not 0"


def check_against_sent(records, lines, clean=True, from_index=None):
    """The independent check: per channel, the words in memory are the
    complete words the driver sent, in order, every one of them (from
    ``from_index[channel]`` on); with ``clean`` no flag is set. Returns the
    word errors (missing, extra or different words, set flags)."""
    errors = []
    by_ch = {}
    for head, data, _, _ in split(records):
        by_ch.setdefault(head.channel, []).append((head, data))
    for line in lines:
        got = by_ch.get(line.channel, [])
        sent = line.sent[(from_index or {}).get(line.channel, 0):]
        for index, s in enumerate(sent):
            if index >= len(got):
                errors.append((line.channel, index, "missing", hex(s.word)))
                continue
            head, data = got[index]
            if data.word != s.word or data.count != 32:
                errors.append((line.channel, index, "word", hex(s.word), hex(data.word),
                               data.count))
            elif clean and any((head.par_err, head.gap_err, head.win_err, head.cut, head.over,
                                head.inv)):
                errors.append((line.channel, index, "flags", head.flags()))
        if len(got) > len(sent):
            errors.append((line.channel, "extra", len(got) - len(sent)))
    return errors


__all__ = ["A429Bench", "SimpleNamespace", "build_dir", "N_CH", "PRE_DEPTH", "BURST_LEN",
           "ChCfg", "GlbCfg", "Head", "Data", "split", "check_items", "check_against_sent",
           "RESP_SLVERR", "RESP_DECERR", "rec_str"]
