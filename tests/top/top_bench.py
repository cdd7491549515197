"""Shared bench for the odeon_trig top-level tests: stimulus (UartSource and a
glitch injector per line, configuration, arm), recording of every line change
and output edge by cycle, memory (AxiRamWrite with stalls and error
injection), and the model chain that predicts records and trig_o.
"""
import ast
import math
import os
import random
import shutil
import subprocess
from dataclasses import dataclass, replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.constants import AxiResp
from cocotbext.uart import UartSource

from common import axi_stalls
from common.axi_stalls import stall_gen
from model import capture_model, rx_model, trig_model
from model.ot_types import (CAP_FLUSH, CAP_PRETRIG, CAP_TRIGGERED, PAR_EVEN, PAR_NONE, PAR_ODD,
                            TRIG_LEVEL, TS_SYNC_LATENCY, TS_W, ChCfg, Frame, GlbCfg, Record,
                            baud_inc_for, pack_cfg)

N_CH = 4
PERIOD_NS = 20
SINCE_RELEASE_MARGIN_NS = 0.01
PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
OVERSAMPLE = int(PARAMS.get("OVERSAMPLE", 16))
ACC_W = int(PARAMS.get("ACC_W", 24))
PRE_DEPTH = int(PARAMS.get("PRE_DEPTH", 32))
BURST_LEN = int(PARAMS.get("BURST_LEN", 16))
MAX_OUTSTANDING = int(PARAMS.get("MAX_OUTSTANDING", 2))
# trig_o after the first stop sample tick (spec 5.2): the stop strobe is that
# tick at 16x and the cycle after it at 8x, and trig_o is a flop after the strobe.
TRIG_DELAY_AFTER_STOP_TICK = {16: 1, 8: 2}[OVERSAMPLE]
TS_MASK = (1 << TS_W) - 1
RESP_SLVERR, RESP_DECERR = 2, 3


def block_stall_gen(rng, low_min, low_max, free):
    """Long stretches of ready low with short free windows."""
    while True:
        for _ in range(rng.randint(low_min, low_max)):
            yield True
        for _ in range(free):
            yield False


def hold_gen(cycles):
    """Ready low for a fixed number of cycles, then free."""
    for _ in range(cycles):
        yield True
    while True:
        yield False


def rec_str(value):
    rec = Record.unpack(value)
    flags = "".join(name for name, bit in (("P", rec.parity_err), ("F", rec.framing_err),
                                           ("B", rec.brk), ("T", rec.trigger), ("L", rec.lost),
                                           ("G", rec.gap)) if bit)
    return f"ch{rec.channel} ts={rec.ts} data={rec.data:#05x} {flags or '-'} lc={rec.lost_count}"


@dataclass
class TxFormat:
    """What a sender puts on the line: rate and frame format."""
    baud: int = 1_000_000
    data_bits: int = 8
    parity: int = PAR_NONE
    two_stop: int = 0


def parity_bit(data, parity):
    ones = bin(data).count("1") & 1
    return ones if parity == PAR_EVEN else ones ^ 1


def encode_frame(fmt, data, kind="ok"):
    """(value, bit count) for a UartSource sending one stop bit of its own.

    The stop bits the receiver samples are sent as data bits so that a low
    stop bit (framing error) or a break can be produced; kinds: ok, parity
    (wrong parity bit), framing (first stop low), framing2 (second stop low),
    break (low through the stop position and one bit beyond)."""
    nbits = fmt.data_bits
    value = data & ((1 << nbits) - 1)
    if kind == "break":
        extra = (1 if fmt.parity != PAR_NONE else 0) + 2
        return 0, nbits + extra
    if fmt.parity != PAR_NONE:
        bit = parity_bit(value, fmt.parity) ^ (1 if kind == "parity" else 0)
        value |= bit << nbits
        nbits += 1
    if kind == "framing":
        nbits += 1            # stop 1 sent as a 0 data bit
    elif fmt.two_stop:
        value |= 1 << nbits   # stop 1 high, UartSource's stop is stop 2
        nbits += 1
        if kind == "framing2":
            nbits += 1        # stop 2 low, then UartSource's stop returns high
    return value, nbits


class TopBench:
    def __init__(self, dut, seed_name):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed_name)
        self.covers = set()
        self.t_release = None
        self.rx_events = []        # (time ns, 4-bit value of rx_i)
        self.trig_events = []      # (time ns, value)
        self.bus_err_events = []
        self.arm_log = []          # (cycle, value): arm_i from that cycle on
        self.apply_log = []        # (cycle, ChCfg list, GlbCfg): cfg_apply_i high in cycle
        self.tx_log = [[] for _ in range(N_CH)]   # (time ns, fmt, data, kind)
        self.fmt = [TxFormat() for _ in range(N_CH)]
        self.inject = {}
        self.b_seen = 0
        self.sources = []
        self.ram = None
        self.obs_events = {}       # output name -> [(time ns, value)]
        self.aw_trace = []         # (issue cycle, addr, beats)
        self.w_trace = []          # (cycle, data, last) of every W beat accepted
        self.commit_trace = []     # (cycle, length) of the writer's commits (harness)
        self.b_trace = []          # (B handshake cycle, bresp)
        self.ts_deposits = []      # (cycle, value): ts deposited at the start of cycle

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    # ------------------------------------------------------------ set-up
    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        for c in range(N_CH):
            getattr(dut, f"line{c}_i").value = 1
            getattr(dut, f"glitch{c}_i").value = 0
        dut.cfg_i.value = pack_cfg([ChCfg() for _ in range(N_CH)], GlbCfg())
        dut.cfg_apply_i.value = 0
        dut.arm_i.value = 0
        if hasattr(dut, "ts_deposit_i"):
            dut.ts_deposit_i.value = 0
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
            self.b_seen += 1
            await original_send(b_txn)

        self.ram.b_channel.send = send_with_injection
        self.sources = [UartSource(getattr(dut, f"line{c}_i"), baud=self.fmt[c].baud, bits=8,
                                   stop_bits=1) for c in range(N_CH)]
        for src in self.sources:
            src.log.setLevel("WARNING")
        self.ram.log.setLevel("WARNING")
        await ClockCycles(dut.clk_i, reset_cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.t_release = get_sim_time("ns")
        cocotb.start_soon(self._record(dut.rx_o, self.rx_events))
        cocotb.start_soon(self._record(dut.trig_o, self.trig_events))
        cocotb.start_soon(self._record(dut.bus_err_o, self.bus_err_events))
        # The capture-end and trigger-address outputs, and the harness's
        # observation points (the netlist harness has only some of them).
        for name in ("done_o", "trig_addr_o", "trig_addr_valid_o", "wr_ptr_o",
                     "obs_wr_idle_o", "obs_ring_empty_o"):
            if hasattr(dut, name):
                self.obs_events[name] = []
                cocotb.start_soon(self._record(getattr(dut, name), self.obs_events[name]))
        cocotb.start_soon(self._record_bursts())
        await ClockCycles(dut.clk_i, 2)

    async def _record_bursts(self):
        """The AXI handshakes by cycle, sampled before each rising edge: every
        burst issued (cycle, addr, beats), every W beat accepted (cycle,
        data, last) and every B handshake (cycle, bresp)."""
        dut = self.dut
        aw_held = False
        has_commit = hasattr(dut, "obs_commit_o")
        while True:
            await FallingEdge(dut.clk_i)
            if int(dut.rst_ni.value) == 0:
                aw_held = False
                continue
            cycle = self.cycle_now()
            aw_valid = int(dut.m_axi_awvalid.value)
            if aw_valid and not aw_held:
                self.aw_trace.append((cycle, int(dut.m_axi_awaddr.value),
                                      int(dut.m_axi_awlen.value) + 1))
            aw_held = bool(aw_valid) and not int(dut.m_axi_awready.value)
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.w_trace.append((cycle, int(dut.m_axi_wdata.value),
                                     int(dut.m_axi_wlast.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_trace.append((cycle, int(dut.m_axi_bresp.value)))
            if has_commit and int(dut.obs_commit_o.value):
                self.commit_trace.append((cycle, int(dut.obs_commit_len_o.value)))

    def responses(self, first=0):
        """[(B handshake cycle, beats, bresp)] from cycle ``first`` on; bursts
        and responses pair in order (one ID)."""
        return [(b, self.aw_trace[k][2], resp) for k, (b, resp) in enumerate(self.b_trace)
                if k < len(self.aw_trace) and b >= first]

    def freed_by_commits(self, cycle, arm_cycle):
        """For predict(freed=...): buffer entries the writer has committed
        (commit_o, observed through the harness) after the arm in
        ``arm_cycle`` and before ``cycle``; a commit frees its entries at the
        end of its cycle."""
        return sum(length for c, length in self.commit_trace if arm_cycle < c < cycle)

    async def reset_in_operation(self, cycles=4):
        """Assert rst_ni between edges, hold, release on a falling edge; the
        recording restarts its cycle count there."""
        dut = self.dut
        await Timer(7, unit="ns")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.arm_i.value = 0
        dut.cfg_apply_i.value = 0
        dut.rst_ni.value = 1
        self.t_release = get_sim_time("ns")
        self.arm_log = []
        self.apply_log = []
        self.b_seen = 0
        self.aw_trace = []
        self.w_trace = []
        self.b_trace = []
        self.commit_trace = []
        self.ts_deposits = []
        await ClockCycles(dut.clk_i, 2)

    async def _record(self, signal, events):
        while True:
            events.append((get_sim_time("ns"), int(signal.value)))
            await signal.value_change

    stalls = axi_stalls.stalls
    random_stalls = axi_stalls.random_stalls

    # ------------------------------------------------------------ cycles
    def now(self):
        return get_sim_time("ns")

    def _since_release(self, time_ns):
        """Whole nanoseconds since the reset release. A later test of the same
        simulation may release a picosecond after a whole nanosecond, so the
        difference is floored with a 10 ps margin, not truncated."""
        return math.floor(time_ns - self.t_release + SINCE_RELEASE_MARGIN_NS)

    def input_cycle(self, time_ns):
        """Cycle in which an input set at a falling edge is sampled (at its end)."""
        return self._since_release(time_ns) // PERIOD_NS

    def rx_cycle(self, time_ns):
        """Cycle whose starting edge first samples an rx_i change at a falling edge."""
        return self._since_release(time_ns) // PERIOD_NS + 1

    def out_cycle(self, time_ns):
        """Cycle in which a flop output that changed at a rising edge holds its value."""
        return self._since_release(time_ns - PERIOD_NS // 2) // PERIOD_NS + 1

    def cycle_now(self):
        return self.input_cycle(self.now())

    # ------------------------------------------------------------ stimulus
    async def apply(self, channels, glb):
        """cfg_i with cfg_apply_i high for one cycle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cfg_i.value = pack_cfg(channels, glb)
        dut.cfg_apply_i.value = 1
        self.apply_log.append((self.input_cycle(self.now()), [replace(c) for c in channels],
                               replace(glb)))
        await FallingEdge(dut.clk_i)
        dut.cfg_apply_i.value = 0

    async def set_arm(self, value):
        await FallingEdge(self.dut.clk_i)
        self.dut.arm_i.value = value
        self.arm_log.append((self.input_cycle(self.now()), value))

    def set_format(self, channel, fmt):
        """Sender settings; call only while that channel's source is idle."""
        self.fmt[channel] = fmt
        src = self.sources[channel]
        if src._baud != fmt.baud:
            src._baud = fmt.baud
            src._restart()

    async def send(self, channel, frames, gap_ns=0, resync=False):
        """frames: list of (data, kind). Back to back when gap_ns is 0: a frame
        with a low stop bit needs no idle time after it (the receiver waits
        in LINE_WAIT for the sender's own stop bit and takes the next start
        edge). With resync, such a frame is still followed by a frame time
        of idle, for callers that want it. After a frame the receiver takes
        for a break (a break, or a low first stop bit after zero data and
        parity bits) the line idles two bit times: BREAK_WAIT needs one."""
        src = self.sources[channel]
        fmt = self.fmt[channel]
        for data, kind in frames:
            await src.wait()
            if gap_ns:
                await Timer(gap_ns, unit="ns")
            value, nbits = encode_frame(fmt, data, kind)
            src._bits = nbits
            self.tx_log[channel].append((self.now(), fmt, data, kind))
            src.write_nowait([value])
            if resync and kind in ("framing", "framing2"):
                await src.wait()
                await Timer((nbits + 4) * 1_000_000_000 // fmt.baud, unit="ns")
            if kind == "break" or (kind == "framing" and value == 0):
                # The receiver needs one high bit time after a break.
                await src.wait()
                await Timer(2 * 1_000_000_000 // fmt.baud, unit="ns")
        await src.wait()

    async def glitch(self, channel, delay_ns, width_ns):
        await Timer(delay_ns, unit="ns")
        sig = getattr(self.dut, f"glitch{channel}_i")
        sig.value = 1
        await Timer(width_ns, unit="ns")
        sig.value = 0

    async def wait_for(self, cond, max_cycles, what):
        for _ in range(max_cycles):
            if cond():
                return
            await RisingEdge(self.dut.clk_i)
        assert cond(), f"cycle {self.cycle_now()}: watchdog, {what} not reached in {max_cycles} cycles"

    async def wait_idle(self, max_cycles=20000):
        await self.wait_for(lambda: all(s.idle() for s in self.sources), max_cycles * 50,
                            "UART sources idle")
        await self.wait_for(lambda: int(self.dut.busy_o.value) == 0, max_cycles, "busy_o low")

    async def disarm_and_drain(self, max_cycles=20000):
        await self.set_arm(0)
        await ClockCycles(self.dut.clk_i, 2)
        await self.wait_for(lambda: int(self.dut.busy_o.value) == 0, max_cycles, "busy_o low")
        await ClockCycles(self.dut.clk_i, 4)

    # ------------------------------------------------------------ prediction
    def transitions(self):
        """Per channel (cycle, level) of rx_i in the current reset segment."""
        per_ch = [[] for _ in range(N_CH)]
        level_at_release = None
        for time_ns, value in self.rx_events:
            if time_ns <= self.t_release:
                level_at_release = value
                continue
            for c in range(N_CH):
                per_ch[c].append((self.rx_cycle(time_ns), (value >> c) & 1))
        if level_at_release is not None:
            for c in range(N_CH):
                # The first synchronizer flop loads rx_i at edge 1.
                per_ch[c].insert(0, (1, (level_at_release >> c) & 1))
        return per_ch

    def out_levels(self, events, end_cycle):
        """Per-cycle values of a recorded flop output in the current segment."""
        values = [0] * (end_cycle + 1)
        marks = []
        for time_ns, value in events:
            cycle = max(self.out_cycle(time_ns), 0) if time_ns > self.t_release else 0
            marks.append((cycle, value))
        marks.sort(key=lambda item: item[0])
        index, current = 0, 0
        for cycle in range(end_cycle + 1):
            while index < len(marks) and marks[index][0] <= cycle:
                current = marks[index][1]
                index += 1
            values[cycle] = current
        return values

    def predict(self, end_cycle=None, bus_err_from_design=False, observed_mem=False,
                freed=None):
        """Run the models over the current segment; returns a Prediction.
        observed_mem: feed the controller model the design's wr_idle and
        ring_empty (memory-paced, spec 7.2) instead of 1; freed(cycle,
        arm_cycle): the buffer entries freed since the arm, by the start of
        that cycle, so that full-buffer drops are predicted (see
        ``freed_by_commits``); None: the buffer never fills."""
        end_cycle = end_cycle or self.cycle_now()
        per_ch = self.transitions()
        applies = [(cycle + 1, chans, glb) for cycle, chans, glb in self.apply_log]

        def run_channels(ts_of, clears):
            """Per channel (frames, adoptions, dropped frames); ``clears``:
            the cycles in which an arm takes effect (arm_start); the channel
            sees ts_clear_i in each and the two cycles after it (spec 4.4)."""
            frames_all = []
            for c in range(N_CH):
                model = rx_model.RxModel(OVERSAMPLE, ACC_W)
                cfgs = [(pend, chans[c]) for pend, chans, _ in applies]
                for pend, raw in cfgs:
                    model.set_cfg(pend, raw)
                frames = model.run(per_ch[c], end_cycle, ts_of, arm_cycles=clears)
                for frame in frames + model.dropped:
                    # The matcher's strobe-cycle framing flag is stop 1 only.
                    frame.framing1_err = frame.stop1_err
                trig_model.channel_hits(frames, model.adopt_cycles, cfgs,
                                        dropped=model.dropped, acc_w=ACC_W)
                frames_all.append((frames, model.adopt_cycles, model.dropped))
            return frames_all

        arm = [0] * (end_cycle + 1)
        for cycle, value in self.arm_log:
            for n in range(max(cycle, 0), end_cycle + 1):
                arm[n] = value
        glb_at = [GlbCfg()] * (end_cycle + 1)
        for pend, _, glb in applies:
            for n in range(max(pend, 0), end_cycle + 1):
                glb_at[n] = glb
        bus_err = self.out_levels(self.bus_err_events, end_cycle) if bus_err_from_design \
            else [0] * (end_cycle + 1)

        mem_paced = observed_mem or freed is not None
        if observed_mem:
            wr_idle = self.out_levels(self.obs_events["obs_wr_idle_o"], end_cycle)
            ring_empty = self.out_levels(self.obs_events["obs_ring_empty_o"], end_cycle)
        else:
            wr_idle = ring_empty = [1] * (end_cycle + 1)

        def chain(channels):
            frames = [frames for frames, _, _ in channels]
            dropped = [dropped for _, _, dropped in channels]
            return capture_chain(N_CH, frames, dropped, arm, glb_at, wr_idle, ring_empty,
                                 bus_err, end_cycle, freed=freed,
                                 ts_deposits=self.ts_deposits)

        # The arm cycles clear ts and drop the frames across their ts_clear
        # windows (spec 4.4); the frames' hits and records move the
        # controller, whose arm cycles these are: repeat until the arm cycles
        # stay put (they move only where a capture's end depends on its
        # frames, so this settles in a pass or two).
        clears = []
        for _ in range(6):
            channels = run_channels(lambda cyc: cyc, clears)
            ctrl_out, _, _ = chain(channels)
            arm_starts = [n for n, out in enumerate(ctrl_out) if out["arm_start"]]
            if arm_starts == clears:
                break
            clears = arm_starts
        else:
            raise AssertionError(f"prediction: arm cycles do not settle ({clears[:8]})")
        ts = [out["ts"] for out in ctrl_out]
        second = run_channels(lambda cyc: ts[cyc] if 0 <= cyc <= end_cycle else 0, clears)
        ctrl_out, pushes, discarded = chain(second)
        assert [n for n, out in enumerate(ctrl_out) if out["arm_start"]] == clears, \
            "prediction: the arm cycles moved with the timestamps"
        pred = Prediction(self, [(frames, adopts) for frames, adopts, _ in second], ctrl_out,
                          end_cycle, pushes, discarded)
        pred.dropped = [dropped for _, _, dropped in second]
        pred.arm_starts = clears
        pred.ts_clear = rx_model.ts_clear_window(clears)
        pred.mem_paced = mem_paced
        return pred

    # ------------------------------------------------------------ memory
    def memory_records(self, base, size, wr_ptr, wrapped):
        """Records in the memory ring in write order (oldest first)."""
        base, size = base & ~7, size & ~7
        words = size // 8
        ptr_words = (wr_ptr - base) // 8
        order = list(range(ptr_words, words)) + list(range(ptr_words)) if wrapped \
            else list(range(ptr_words))
        return [int.from_bytes(self.ram.read(base + 8 * i, 8), "little") for i in order]

    def clear_memory(self, base, size):
        self.ram.write(base & ~7, bytes(size & ~7))

    def check_session(self, session, glb, extra_ok=False):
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
        assert int(dut.ovf_o.value) == 0, "ovf_o set without backpressure"
        assert got == exp_mem, "memory does not match the predicted records"
        assert wrapped == int(exp_wrapped), f"wrap_o {wrapped}, expected {int(exp_wrapped)}"
        assert wr_ptr == exp_ptr, f"wr_ptr_o {wr_ptr:#x}, expected {exp_ptr:#x}"
        assert int(dut.bus_err_o.value) == 0
        self.log.info("session at cycle %d: %d records in memory (%d pre-trigger), wrap %d",
                      session.arm_cycle, len(exp_mem), len(session.retained), wrapped)
        return got

    def report_mismatch(self, got, exp):
        self.log.error("memory: %d records, prediction: %d", len(got), len(exp))
        for c in range(N_CH):
            got_c = [r for r in got if Record.unpack(r).channel == c]
            exp_c = [r for r in exp if Record.unpack(r).channel == c]
            for index, (g, e) in enumerate(zip(got_c, exp_c)):
                if g != e:
                    self.log.error("ch%d record %d: memory %s / predicted %s", c, index,
                                   rec_str(g), rec_str(e))
                    break
            else:
                if len(got_c) != len(exp_c):
                    self.log.error("ch%d: %d records in memory, %d predicted", c, len(got_c),
                                   len(exp_c))
        for index, (g, e) in enumerate(zip(got, exp)):
            if g != e:
                self.log.error("first difference at %d: memory %s / predicted %s", index,
                               rec_str(g), rec_str(e))
                break

    def check_axi(self):
        violations = int(self.dut.axi_violations_o.value)
        assert violations == 0, f"{violations} AXI protocol violations (see the simulator log)"

    def check_trig(self, pred, first=0, last=None):
        """trig_o per cycle equals the controller model's, over a cycle window."""
        last = last if last is not None else pred.end_cycle
        observed = self.out_levels(self.trig_events, pred.end_cycle)
        expected = [out["trig"] for out in pred.ctrl]
        for n in range(first, last + 1):
            assert observed[n] == expected[n], (
                f"cycle {n}: trig_o {observed[n]}, model {expected[n]}"
                f" (model rises at {[k for k in range(first, last + 1) if expected[k] and not expected[k - 1]][:5]},"
                f" design at {[k for k in range(first, last + 1) if observed[k] and not observed[k - 1]][:5]})")

    # ------------------------------------------------------------ capture end
    def level_at(self, name, cycle):
        """A recorded output's value in a cycle of the current segment."""
        return self.out_levels(self.obs_events[name], cycle)[cycle]

    async def wait_done(self, max_cycles=60000):
        """Until done_o is high and busy_o low (the capture ended on its count)."""
        await self.wait_for(lambda: int(self.dut.done_o.value) == 1
                            and int(self.dut.busy_o.value) == 0, max_cycles, "done_o")
        await ClockCycles(self.dut.clk_i, 4)

    def trigger_index(self, records):
        """Index of the trigger record (the first with its flag) in a record list."""
        return next((k for k, r in enumerate(records) if Record.unpack(r).trigger), None)

    def check_trig_addr(self, pred, session, glb, bus_err=False):
        """trig_addr_o and trig_addr_valid_o (spec 8) against the model: the
        address of the trigger record in the predicted write order, valid
        from the cycle after the B handshake of the burst holding that beat
        (the beat is found on the bus by its position in the write order).
        Returns the trigger record's index in the write order (None: none)."""
        dut = self.dut
        base, size = glb.ring_base & ~7, glb.ring_size & ~7
        index = self.trigger_index(session.expected)
        valid_now = int(dut.trig_addr_valid_o.value)
        addr_now = int(dut.trig_addr_o.value)
        valid = self.out_levels(self.obs_events["trig_addr_valid_o"], pred.end_cycle)
        first = session.arm_cycle + 1
        if index is None or size < 8:
            assert valid_now == 0 and not any(valid[first:]), "trig_addr_valid_o without a trigger record"
            assert addr_now == 0, f"trig_addr_o {addr_now:#x} without a trigger record"
            return None
        exp_addr = base + (8 * index) % size
        # The burst holding beat `index` of this capture, and its response.
        beats = [w for w in self.w_trace if w[0] > session.arm_cycle]
        assert len(beats) > index, f"trigger record {index}: only {len(beats)} beats on the bus"
        assert (beats[index][1] >> 55) & 1, "the beat at the trigger record's place has no trigger bit"
        burst = sum(1 for w in beats[:index] if w[2])
        responses = [b for b in self.b_trace if b[0] > session.arm_cycle]
        errors_before = [r for r in responses[:burst + 1] if r[1] in (RESP_SLVERR, RESP_DECERR)]
        if bus_err and (errors_before or len(responses) <= burst):
            assert valid_now == 0 and not any(valid[first:]), \
                "trig_addr_valid_o set although the trigger record's burst was not committed"
            self.log.info("trigger record %d at %#x: its burst got no OKAY, never valid",
                          index, exp_addr)
            return index
        assert not errors_before, f"error response before the trigger record's burst: {responses}"
        b_cycle = responses[burst][0]
        rise = next((n for n in range(first, pred.end_cycle + 1) if valid[n]), None)
        assert rise == b_cycle + 1, (
            f"trig_addr_valid_o rises in cycle {rise}, the trigger burst's response was in "
            f"cycle {b_cycle}")
        assert all(valid[rise:]), "trig_addr_valid_o fell before the next arm"
        assert addr_now == exp_addr, (
            f"trig_addr_o {addr_now:#x}, trigger record {index} of the write order at {exp_addr:#x}")
        self.log.info("trigger record %d at %#x, valid from cycle %d", index, exp_addr, rise)
        return index

    def check_done(self, pred, session, expect):
        """done_o per cycle of the session against the model."""
        last = pred.end_cycle
        for index, other in enumerate(pred.sessions):
            if other is session and index + 1 < len(pred.sessions):
                last = pred.sessions[index + 1].arm_cycle
        observed = self.out_levels(self.obs_events["done_o"], pred.end_cycle)
        model = [out["done"] for out in pred.ctrl]
        if pred.mem_paced:
            for n in range(session.arm_cycle + 1, last + 1):
                assert observed[n] == model[n], f"cycle {n}: done_o {observed[n]}, model {model[n]}"
        else:
            # The model's flush ends as if memory kept pace: done_o may rise later.
            assert observed[last] == model[last] == int(expect), (
                f"done_o {observed[last]}, model {model[last]}, expected {int(expect)}")
            rise_obs = next((n for n in range(session.arm_cycle + 1, last + 1) if observed[n]), None)
            rise_mod = next((n for n in range(session.arm_cycle + 1, last + 1) if model[n]), None)
            assert (rise_obs is None) == (rise_mod is None)
            if rise_obs is not None:
                assert rise_obs >= rise_mod, f"done_o rose in cycle {rise_obs}, before the model ({rise_mod})"

    # ------------------------------------------------------------ sigrok
    def sigrok_check(self, pred, records, channels, strict_channels, from_cycle=None):
        """Decode the rx_i dump with sigrok-cli's UART decoder and compare it
        with the records of ``channels``, from this session's arm on.

        Every record must have a start edge of its own on rx_i (no two
        records of a channel share a timestamp: after a low stop bit the
        receiver waits for the line to rise, spec 4.3 LINE_WAIT), and sigrok
        must decode a frame at that edge with the record's data, good exactly
        when the record has no parity error, no first-stop framing error and
        no break. On strict channels every frame sigrok decodes must also be
        a record.

        One difference of sigrok's decoder remains and is the only exclusion:
        it samples the first stop bit only and then waits for a falling edge,
        so a low second stop bit is a start bit to it, and it may stay
        misaligned for the frames that follow back to back. Such a run of
        sigrok frames must begin at the leading edge of a second-stop framing
        error's low stop bit (checked); the records whose start edges fall
        inside the run are left out. Channels with glitches cannot be checked
        at all: sigrok has no glitch filter."""
        exe = shutil.which("sigrok-cli")
        assert exe, "sigrok-cli not found: the independent decode cannot run"
        per_ch = self.transitions()
        # The edge register loads ts in the cycle after rx_i's low is first
        # sampled; the record carries that value minus 2.
        cycles_of_ts = {}
        for n, out in enumerate(pred.ctrl):
            cycles_of_ts.setdefault(out["ts"], []).append(n)
        falls = [{cyc for cyc, lvl in per_ch[c] if lvl == 0} for c in range(N_CH)]

        def start_cycle(channel, ts_rec):
            for n in reversed(cycles_of_ts.get((ts_rec + 2) & TS_MASK, [])):
                if n - 1 in falls[channel]:
                    return n - 1
            return None
        checked = with_errors = left_out = 0
        # Earlier sessions may use other formats: decode from this session's arm on.
        if from_cycle is None:
            from_cycle = pred.sessions[-1].arm_cycle if pred.sessions else 0
        for c in channels:
            fmt = self.fmt[c]
            recs = [Record.unpack(value) for value in records]
            recs = [rec for rec in recs if rec.channel == c]
            stamps = [rec.ts for rec in recs]
            repeated = sorted({ts for ts in stamps if stamps.count(ts) > 1})
            assert not repeated, f"ch{c}: records repeat timestamps {repeated[:5]}"
            # The model's frame behind each record, for the kind of its error.
            model_of = {(f.ts - TS_SYNC_LATENCY) & TS_MASK: f for f in pred.frames[c]
                        if f.done_cycle >= from_cycle}
            by_cycle = {}
            for rec in recs:
                cycle = start_cycle(c, rec.ts)
                assert cycle is not None, f"ch{c}: record ts {rec.ts} matches no start edge on rx_i"
                assert rec.ts in model_of, f"ch{c}: record ts {rec.ts} is no frame of the model"
                by_cycle[cycle] = rec
            path = os.path.join(build_dir(), f"rx{c}.vcd")
            with open(path, "w") as vcd:
                vcd.write("$timescale 20 ns $end\n$scope module tb $end\n"
                          "$var wire 1 ! rx $end\n$upscope $end\n$enddefinitions $end\n")
                level_then = 1
                changes = []
                for cycle, level in per_ch[c]:
                    if cycle <= from_cycle:
                        level_then = level
                    elif level != (changes[-1][1] if changes else level_then):
                        changes.append((cycle - from_cycle, level))
                vcd.write(f"#0\n{level_then}!\n")
                for cycle, level in changes:
                    vcd.write(f"#{cycle}\n{level}!\n")
                vcd.write(f"#{(changes[-1][0] if changes else 0) + 2000}\n")
            parity = {PAR_NONE: "none", PAR_EVEN: "even", PAR_ODD: "odd"}[fmt.parity]
            cmd = [exe, "-I", "vcd", "-i", path, "-P",
                   f"uart:rx=rx:baudrate={fmt.baud}:data_bits={fmt.data_bits}:parity={parity}",
                   "-A", "uart=rx-start:rx-data:rx-parity-err:rx-warnings:rx-break",
                   "--protocol-decoder-samplenum"]
            self.log.info("sigrok-cli on ch%d: %s", c, " ".join(cmd[5:7]))
            out = subprocess.run(cmd, capture_output=True, text=True, timeout=120, check=True).stdout
            # A record's ts is the cycle before rx_i's low is first sampled, from arm.
            decoded = sorted((start + from_cycle, data, good)
                             for start, data, good in parse_sigrok(out))
            rec_cycles = sorted(by_cycle)
            # Level changes of this line only (per_ch also repeats its level
            # at the other lines' changes).
            line_falls = [cyc for cyc, lvl in rx_model.normalize(per_ch[c]) if lvl == 0]

            def record_at(start):
                return next((by_cycle[s] for s in (start, start - 1, start + 1) if s in by_cycle),
                            None)
            # Runs of sigrok frames that start at no record's edge, each with
            # the record before it (None: before the first record).
            runs, current, last_rec = [], None, None
            for start, data, good in decoded:
                rec = record_at(start)
                if rec is not None:
                    last_rec, current = rec, None
                elif current is None:
                    current = [start, start, last_rec]
                    runs.append(current)
                else:
                    current[1] = start
            excluded = set()
            for run_first, run_last, before in runs:
                frame = model_of[before.ts] if before is not None else None
                second_stop = frame is not None and frame.framing_err and not frame.stop1_err \
                    and not frame.brk
                # The leading edge of that frame's low second stop bit: the
                # last fall on rx_i before the model's second-stop sample.
                stop2_edge = max((cyc for cyc in line_falls if cyc <= frame.done_cycle),
                                 default=None) if second_stop else None
                explained = stop2_edge is not None and abs(run_first - stop2_edge) <= 1
                if explained:
                    # Records sigrok ran over until it met a record's start edge again.
                    resync = min((d for d, _, _ in decoded
                                  if d > run_last and record_at(d) is not None), default=None)
                    missed = [s for s in rec_cycles
                              if run_first < s and (resync is None or s < resync - 1)
                              and not any(abs(s - d) <= 1 for d, _, _ in decoded)]
                    excluded.update(missed)
                    left_out += len(missed)
                    self.log.info("ch%d: sigrok takes the low second stop bit at cycle %d for a "
                                  "start bit; %d records until it resynchronizes left out", c,
                                  run_first, len(missed))
                elif c in strict_channels and rec_cycles and \
                        rec_cycles[0] <= run_first <= rec_cycles[-1]:
                    raise AssertionError(
                        f"ch{c}: sigrok frames at cycles {run_first}..{run_last} start at no "
                        f"record's edge and follow no second-stop framing error (record before: "
                        f"{before})")
            by_start = {start: (data, good) for start, data, good in decoded}
            for cycle, rec in sorted(by_cycle.items()):
                if cycle in excluded:
                    continue
                frame = model_of[rec.ts]
                want_good = not (rec.parity_err or rec.brk or (rec.framing_err and frame.stop1_err))
                match = [by_start[s] for s in (cycle, cycle - 1, cycle + 1) if s in by_start]
                if not match or match[0] != (rec.data, want_good):
                    near = sorted((s, v) for s, v in by_start.items() if abs(s - cycle) < 3000)
                    sent = [(self.rx_cycle(t), fmt_.baud, fmt_.data_bits, d, k)
                            for t, fmt_, d, k in self.tx_log[c] if abs(self.rx_cycle(t) - cycle) < 3000]
                    self.log.error("ch%d sigrok frames near cycle %d: %s", c, cycle, near)
                    self.log.error("ch%d rx_i near: %s", c,
                                   [t for t in per_ch[c] if abs(t[0] - cycle) < 600])
                    self.log.error("ch%d model frames near: %s", c,
                                   [(f.start_cycle, f.data, f.parity_err, f.framing_err, f.brk)
                                    for f in pred.frames[c] if abs(f.start_cycle - cycle) < 3000])
                    self.log.error("ch%d sent near cycle %d: %s; applies %s; adoptions %s", c, cycle,
                                   sent, [a for a, _, _ in self.apply_log], pred.adopt_cycles[c])
                assert match, f"ch{c}: record ts {rec.ts} (cycle {cycle}) has no sigrok frame"
                assert match[0] == (rec.data, want_good), (
                    f"ch{c}: record ts {rec.ts} data {rec.data:#x} good {int(want_good)}, "
                    f"sigrok {match[0]}")
                checked += 1
                with_errors += int(rec.parity_err or rec.framing_err or rec.brk)
        self.log.info("sigrok-cli agrees on %d records (%d with an error); %d left out after "
                      "second-stop framing errors", checked, with_errors, left_out)
        return checked


def build_dir():
    """The run's build directory (never committed): dumps go there."""
    module = os.environ.get("COCOTB_TEST_MODULES", "top").split(",")[0]
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build_root = os.environ.get("OT_BUILD_DIR", os.path.join(root, "build"))
    path = os.path.join(build_root, "test", f"{module}.{variant}")
    os.makedirs(path, exist_ok=True)
    return path


def parse_sigrok(text):
    """[(start sample, data, good)] from sigrok-cli's annotated UART output."""
    frames = []
    current = None
    breaks = []
    for line in text.splitlines():
        span, _, ann = line.partition(" ")
        ann = ann.split(": ", 1)[-1].strip()
        try:
            start, end = (int(x) for x in span.split("-"))
        except ValueError:
            continue
        if ann == "Start bit":
            if current:
                frames.append(current)
            current = [start, None, True]
        elif current is not None and current[1] is None and all(
                ch in "0123456789ABCDEFabcdef" for ch in ann) and ann:
            current[1] = int(ann, 16)
        elif ann in ("Parity error", "Frame error") and current is not None:
            current[2] = False
        elif ann == "Break condition":
            breaks.append((start, end))
    if current:
        frames.append(current)
    out = []
    for start, data, good in frames:
        if any(b0 <= start <= b1 for b0, b1 in breaks):
            good = False
        out.append((start, data, good and data is not None))
    return out


class ChainPush:
    """One packer push in the chain: its cycle, the session it falls in, the
    record as written (lost fields applied) and what the buffer did with it:
    ``pretrig`` (written by the PRETRIG rule), ``post`` (written after the
    trigger event), ``dropped`` (full buffer), ``discarded`` (not taken, or
    PRETRIG with pre_depth 0)."""

    def __init__(self, cycle, session, record, kind, capt, state):
        self.cycle = cycle
        self.session = session
        self.record = record
        self.kind = kind
        self.capt = capt
        self.state = state


def capture_chain(n_ch, frames, dropped, arm, glb_at, wr_idle, ring_empty, bus_err, end_cycle,
                  freed=None, pre_depth_param=None, ts_deposits=()):
    """The capture path of the top, cycle by cycle (spec 5.3, 6.2, 7): the
    controller model, the packer model and the buffer's store rule, fed with
    the receiver models' frames. In each frame's stop strobe cycle the
    controller's ``capture`` and ``fire`` give the frame its ``capt`` bit and
    its ``trigger`` field (``hit & fire``); the frames' ungated hits are the
    controller's ``hit_i``; the channels' ``inflight`` (a captured frame from
    the cycle after its strobe through its grant), the packer's
    ``push_capt`` and the buffer's ``stored``/``stored_trig`` go back to the
    controller in the same cycle.

    frames, dropped: per channel, the completed frames and those dropped
    across an arm (spec 4.4; one whose strobe came before its clear still
    makes an event). arm, glb_at (GlbCfg pending), wr_idle, ring_empty,
    bus_err: per cycle. freed(cycle, arm_cycle): entries the writer has
    freed in the buffer by the start of that cycle, counted from the arm in
    arm_cycle (None: the memory keeps up, the buffer never fills). ts_deposits: (cycle, value)
    pairs, the time base set to value from the start of that cycle (a
    testbench deposit into the controller's counter). Returns (ctrl outputs per
    cycle, pushes [ChainPush], frames discarded from a frame register by
    ts_clear [(cycle, channel, frame)])."""
    pre_depth_param = pre_depth_param or PRE_DEPTH
    depth = capture_model.buffer_depth(pre_depth_param, n_ch)
    ctrl = capture_model.CtrlModel(n_ch)
    pack = capture_model.PackModel(n_ch)
    strobes = {}
    for c in range(n_ch):
        for frame in list(frames[c]) + [f for f in dropped[c] if f.strobe_cycle >= 0]:
            if 0 <= frame.strobe_cycle <= end_cycle:
                strobes.setdefault(frame.strobe_cycle, []).append((c, frame))
    done = sorted(((f.done_cycle, c, f) for c in range(n_ch) for f in frames[c]),
                  key=lambda item: (item[0], item[1]))
    drop_end = {}
    for c in range(n_ch):
        for frame in dropped[c]:
            if frame.strobe_cycle >= 0:
                # A ts_clear cycle clears the held capt (spec 4.5).
                drop_end[id(frame)] = max(frame.drop_cycle, frame.strobe_cycle + 1)
    waiting = [[] for _ in range(n_ch)]
    in_flight = [dict() for _ in range(n_ch)]  # id -> frame, captured and not yet granted
    leave_after = {}                           # cycle -> [(channel, frame id)]
    flying = 0
    outs, pushes, discarded = [], [], []
    index = 0
    session = -1
    arm_cycle = 0
    keep = 0
    held_pre = 0
    writes = 0        # entries written since the arm (pre-trigger ones once kept)
    drops = 0
    deposits = dict(ts_deposits)
    # Quiet cycles (no strobe, no frame waiting or in flight, no push, the
    # controller's inputs as in the cycle before and its flops unchanged by
    # it) repeat the cycle before with ts one higher.
    prev_key = None
    prev_steady = False
    for n in range(end_cycle + 1):
        if n in deposits:
            ctrl.ts = deposits[n] & TS_MASK
        key = (arm[n], wr_idle[n], ring_empty[n], bus_err[n], id(glb_at[n]))
        quiet = (n not in strobes and not flying and not pack.push and not any(waiting)
                 and (index >= len(done) or done[index][0] + 1 > n))
        if quiet and prev_steady and key == prev_key:
            out = dict(outs[-1])
            out["ts"] = ctrl.ts
            ctrl.ts = (ctrl.ts + 1) & TS_MASK
            outs.append(out)
            for c, frame_key in leave_after.pop(n, ()):
                if in_flight[c].pop(frame_key, None) is not None:
                    flying -= 1
            continue
        before = ctrl.signature()
        pre = ctrl.comb(arm[n], wr_idle[n])
        hit_mask = 0
        for c, frame in strobes.get(n, ()):
            hit = int(getattr(frame, "hit", frame.trigger))
            if hit:
                hit_mask |= 1 << c
            frame.hit = hit
            frame.trigger = hit & pre["fire"]
            frame.capt = pre["capture"]
            if frame.capt:
                end = drop_end.get(id(frame))
                in_flight[c][id(frame)] = frame
                flying += 1
                if end is not None:
                    leave_after.setdefault(end, []).append((c, id(frame)))
        inflight_mask = 0
        if flying:
            for c in range(n_ch):
                if in_flight[c] and any(f.strobe_cycle < n for f in in_flight[c].values()):
                    inflight_mask |= 1 << c
        while index < len(done) and done[index][0] + 1 <= n:
            waiting[done[index][1]].append(done[index][2])
            index += 1
        push = {"push": 0, "push_rec": 0, "push_capt": 0}
        if any(waiting) or pack.push:
            valid = sum(1 << c for c in range(n_ch) if waiting[c])
            heads = [to_frame(waiting[c][0]) if waiting[c] else Frame() for c in range(n_ch)]
            push = pack.step({"frame_valid": valid, "frame": heads})
            if push["granted"] is not None:
                granted = waiting[push["granted"]].pop(0)
                leave_after.setdefault(n, []).append((push["granted"], id(granted)))
        if pre["ts_clear"]:
            # A completed frame not taken in a ts_clear cycle is discarded (spec 4.4).
            for c in range(n_ch):
                for frame in waiting[c]:
                    discarded.append((n, c, frame))
                    leave_after.setdefault(n, []).append((c, id(frame)))
                waiting[c] = []
        stored = stored_trig = dropped_trig = 0
        if push["push"] and session >= 0:
            taken = not pre["arm_start"] and (
                pre["store"] or (pre["flush_capt"] and push["push_capt"]))
            record = push["push_rec"]
            if not taken:
                kind = "discarded"
            elif pre["pretrig"]:
                kind = "pretrig" if keep else "discarded"
                if keep:
                    held_pre = min(held_pre + 1, keep)
                    writes = held_pre
            else:
                held = writes - (freed(n, arm_cycle) if freed is not None else writes)
                if held < depth:
                    kind = "post"
                    if drops:
                        record = replace(Record.unpack(record), lost=1,
                                         lost_count=drops).pack()
                    drops = 0
                    writes += 1
                else:
                    kind = "dropped"
                    drops = min(drops + 1, capture_model.LOST_COUNT_MAX)
            stored = int(kind in ("pretrig", "post"))
            stored_trig = stored & ((record >> 55) & 1)
            dropped_trig = int(kind == "dropped") & ((record >> 55) & 1)
            pushes.append(ChainPush(n, session, record, kind, push["push_capt"], pre["state"]))
        out = ctrl.step({"arm": arm[n], "hit": hit_mask, "glb_cfg": glb_at[n],
                         "wr_idle": wr_idle[n], "ring_empty": ring_empty[n],
                         "bus_err": bus_err[n], "inflight": inflight_mask,
                         "push_capt": push["push_capt"], "stored": stored,
                         "stored_trig": stored_trig, "dropped_trig": dropped_trig,
                         "comb": pre})
        out["inflight"] = inflight_mask
        out["push_capt"] = push["push_capt"]
        out["stored"] = stored
        outs.append(out)
        for c, frame_key in leave_after.pop(n, ()):
            if in_flight[c].pop(frame_key, None) is not None:
                flying -= 1
        prev_steady = quiet and ctrl.signature() == before and not out["arm_start"]
        prev_key = key
        if out["arm_start"]:
            session += 1
            arm_cycle = n
            keep = min(glb_at[n].pre_depth, pre_depth_param)
            held_pre = writes = drops = 0
    return outs, pushes, discarded


class Session:
    """One arm-to-arm stretch of the prediction."""

    def __init__(self, arm_cycle, glb):
        self.arm_cycle = arm_cycle
        self.glb = glb
        self.pretrig = []
        self.post = []
        self.post_with_cycles = []
        self.dropped = []
        self.trigger_cycle = None
        self.flush_cycle = None
        self.stop_cycle = None
        self.end_cycle = None
        self.ctrl = None

    @property
    def retained(self):
        return capture_model.retained(self.pretrig, self.glb.pre_depth, PRE_DEPTH)

    @property
    def expected(self):
        return self.retained + self.post


class Prediction:
    """Frames per channel, controller outputs per cycle and the records each
    session must leave in memory (drops only where ``freed`` was given)."""

    def __init__(self, bench, channels, ctrl, end_cycle, pushes, discarded):
        self.channels = channels
        self.ctrl = ctrl
        self.end_cycle = end_cycle
        self.frames = [frames for frames, _ in channels]
        self.adopt_cycles = [adopts for _, adopts in channels]
        self.sessions = []
        self.pushes = pushes
        # Completed frames discarded from a receiver's frame register during
        # ts_clear, and records pushed while store was low in PRETRIG or
        # TRIGGERED (spec 4.4): (cycle, channel, frame) and (cycle, record).
        self.discarded = discarded
        self.unstored = [(p.cycle, p.record) for p in pushes
                         if p.kind == "discarded" and p.state in (CAP_PRETRIG, CAP_TRIGGERED)
                         and ctrl[p.cycle]["ts_clear"]]
        for n, out in enumerate(ctrl):
            if out["arm_start"]:
                self.sessions.append(Session(n, GlbCfg.unpack(self.glb_pending(bench, n))))
        for session in self.sessions:
            session.ctrl = ctrl
        for index, session in enumerate(self.sessions):
            last = self.sessions[index + 1].arm_cycle if index + 1 < len(self.sessions) \
                else end_cycle + 1
            for n in range(session.arm_cycle + 1, last):
                state = ctrl[n]["state"]
                if state == CAP_TRIGGERED and session.trigger_cycle is None:
                    session.trigger_cycle = n - 1
                if state == CAP_FLUSH and session.flush_cycle is None:
                    session.flush_cycle = n
                if ctrl[n]["stop"] and session.stop_cycle is None:
                    session.stop_cycle = n - 1
                if session.flush_cycle is not None and state not in (CAP_FLUSH,) \
                        and session.end_cycle is None:
                    session.end_cycle = n
        for push in pushes:
            if push.session < 0:
                continue
            session = self.sessions[push.session]
            if push.kind == "pretrig":
                session.pretrig.append(push.record)
            elif push.kind == "post":
                session.post.append(push.record)
                session.post_with_cycles.append((push.cycle, push.record))
            elif push.kind == "dropped":
                session.dropped.append((push.cycle, push.record))

    @staticmethod
    def glb_pending(bench, cycle):
        glb = GlbCfg()
        for apply_cycle, _, value in bench.apply_log:
            if apply_cycle + 1 <= cycle:
                glb = value
        return glb.pack()

    def hits(self):
        """[(strobe cycle, channel, frame)] of every frame with the trigger flag."""
        out = []
        for c, frames in enumerate(self.frames):
            for frame in frames:
                if frame.trigger:
                    out.append((frame.strobe_cycle, c, frame))
        return sorted(out, key=lambda item: item[0])


def trig_delays(observed, ticks, window=8):
    """trig_o's delay after each first stop sample tick of ``ticks`` (events
    that raise trig_o): the first cycle after the tick with trig_o high
    (None: none within ``window``). observed: trig_o per cycle. Returns
    (delays by tick, crowded ticks): a tick with another within ``window``
    cycles before it could see that event's trig_o first, so it is not
    measured."""
    ordered = sorted(set(ticks))
    delays, crowded = {}, set()
    for index, tick in enumerate(ordered):
        if index and tick - ordered[index - 1] <= window:
            crowded.add(tick)
            continue
        delays[tick] = next((n - tick for n in range(tick + 1, min(tick + window + 1,
                                                                   len(observed)))
                             if observed[n]), None)
    return delays, crowded


def to_frame(rx_frame):
    return Frame(ts=rx_frame.ts, data=rx_frame.data, parity_err=rx_frame.parity_err,
                 framing_err=rx_frame.framing_err, brk=rx_frame.brk,
                 trigger=rx_frame.trigger, gap=rx_frame.gap,
                 capt=int(getattr(rx_frame, "capt", 0)))


def channel_cfg(fmt, enable=1, rx_baud=None, **fields):
    """ChCfg for a receiver matching a sender format (rx_baud: receiver's rate)."""
    return ChCfg(enable=enable, baud_inc=baud_inc_for(rx_baud or fmt.baud, OVERSAMPLE,
                                                      acc_w=ACC_W),
                 data_bits=fmt.data_bits, parity=fmt.parity, two_stop=fmt.two_stop, **fields)


__all__ = ["TopBench", "TxFormat", "channel_cfg", "encode_frame", "stall_gen", "hold_gen",
           "block_stall_gen",
           "rec_str", "PAR_EVEN", "PAR_ODD", "PAR_NONE", "TRIG_LEVEL", "CAP_PRETRIG",
           "RESP_SLVERR", "RESP_DECERR", "BURST_LEN", "PRE_DEPTH", "GlbCfg", "ChCfg", "Record"]
