"""Bench for the probe tests of odeon_trig at any legal parameter set (N_CH
1..8, harness tb_odeon_trig): stimulus, recording by cycle of lines,
outputs, AXI burst issues and responses, and the prediction of records,
bursts and trig_o with the models in tests/model. What is the same for four
channels comes from top_bench.
"""
import random
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from cocotbext.axi.constants import AxiResp
from cocotbext.uart import UartSource

from model import capture_model, rx_model, trig_model
from model.ot_types import (CAP_FLUSH, CAP_PRETRIG, CAP_TRIGGERED, ChCfg, Frame, GlbCfg, Record,
                            pack_cfg)
from top_bench import (ACC_W, BURST_LEN, MAX_OUTSTANDING, OVERSAMPLE, PARAMS, PERIOD_NS, PRE_DEPTH,
                       TS_MASK, TopBench, TxFormat, capture_chain, channel_cfg, rec_str,
                       stall_gen, to_frame)
from top_bench import block_stall_gen as slow_gen  # a slow memory

N_CH = int(PARAMS.get("N_CH", 4))
DEPTH = capture_model.buffer_depth(PRE_DEPTH, N_CH)
LOST_COUNT_MAX = 7


def blocked_gen():
    while True:
        yield True


def pattern_cfg(fmt, byte, **fields):
    """A one-byte full-mask pattern trigger on a channel of format fmt."""
    return channel_cfg(fmt, pat_len=1, pat_byte=[byte, 0, 0, 0], pat_mask=[0x1FF, 0, 0, 0],
                       **fields)


def burst_limit(glb, off, burst_len=BURST_LEN):
    """Spec 8: min(BURST_LEN, words to the ring end, words to the 4 KB boundary)."""
    base, size = glb.ring_base & ~7, glb.ring_size & ~7
    addr = base + off
    return min(burst_len, (size - off) // 8, (4096 - addr % 4096) // 8)


def greedy_bursts(glb, total, start_off=0, burst_len=BURST_LEN):
    """[(addr, beats)] when every burst before FLUSH is a full-limit one and
    FLUSH sends the rest (spec 8): the chunking of the record stream by the
    limit at each offset."""
    base, size = glb.ring_base & ~7, glb.ring_size & ~7
    out, off, left = [], start_off, total
    while left > 0:
        beats = min(burst_limit(glb, off, burst_len), left)
        out.append((base + off, beats))
        off = (off + 8 * beats) % size
        left -= beats
    return out


class Session:
    """One arm-to-arm stretch of the prediction."""

    def __init__(self, arm_cycle, glb):
        self.arm_cycle = arm_cycle
        self.glb = glb
        self.pretrig = []          # packed records pushed in PRETRIG
        self.post = []             # (push cycle, packed record) pushed in TRIGGERED
        self.trigger_cycle = None  # the trigger-event cycle
        self.flush_cycle = None    # first cycle in FLUSH
        self.end_cycle = None      # first cycle back in IDLE (or None)
        self.discarded = []        # (cycle, record) pushed in IDLE/FLUSH/HALTED

    @property
    def retained(self):
        return capture_model.retained(self.pretrig, self.glb.pre_depth, PRE_DEPTH)

    def written(self, b_done=None, slack=2):
        """The records the buffer writes, in order, with drops (spec 7.1).

        b_done: [(cycle, beats)] of OKAY responses in this session; entries
        free at the response, give or take ``slack`` cycles. Returns
        (records, dropped count, ambiguous pushes): a push whose write-or-drop
        decision depends on that slack is listed so a test can avoid it."""
        b_done = sorted(b_done or [])
        records = list(self.retained)
        writes = len(records)
        pending = total = 0
        ambiguous = []
        for cycle, rec in self.post:
            freed_early = sum(beats for b, beats in b_done if b + 1 <= cycle)
            freed_late = sum(beats for b, beats in b_done if b + 1 + slack <= cycle)
            held_early = writes - freed_early
            held_late = writes - freed_late
            if (held_early < DEPTH) != (held_late < DEPTH):
                ambiguous.append(cycle)
            if held_late < DEPTH:
                if pending:
                    rec = replace(Record.unpack(rec), lost=1, lost_count=pending).pack()
                records.append(rec)
                writes += 1
                pending = 0
            else:
                pending = min(pending + 1, LOST_COUNT_MAX)
                total += 1
        return records, total, ambiguous

    @property
    def expected(self):
        return self.retained + [rec for _, rec in self.post]


class Prediction:
    def __init__(self, bench, frames, adopts, ctrl, end_cycle, pushes):
        self.frames = frames
        self.adopt_cycles = adopts
        self.ctrl = ctrl
        self.end_cycle = end_cycle
        self.sessions = []
        self.pushes = pushes
        self._pack(bench, pushes)

    def _pack(self, bench, pushes):
        prev_state = None
        session = None
        starts = {n for n, out in enumerate(self.ctrl) if out["arm_start"]}
        by_cycle = {}
        for push in pushes:
            by_cycle.setdefault(push.cycle, []).append(push)
        for n in range(self.end_cycle + 1):
            out_ctrl = self.ctrl[n]
            state = out_ctrl["state"]
            if session is not None and prev_state != state:
                if state == CAP_TRIGGERED and session.trigger_cycle is None:
                    session.trigger_cycle = n - 1
                if state == CAP_FLUSH and session.flush_cycle is None:
                    session.flush_cycle = n
                if state not in (CAP_PRETRIG, CAP_TRIGGERED, CAP_FLUSH) and session.end_cycle is None:
                    session.end_cycle = n
            prev_state = state
            for push in by_cycle.get(n, ()):
                if session is None:
                    continue
                if push.kind == "pretrig":
                    session.pretrig.append(push.record)
                elif push.kind in ("post", "dropped"):
                    # written() decides the drops from the responses
                    session.post.append((n, push.record))
                else:
                    session.discarded.append((n, push.record))
            if n in starts:
                session = Session(n, GlbCfg.unpack(bench_glb(bench, n)))
                self.sessions.append(session)


def bench_glb(bench, cycle):
    """The pending global configuration in a cycle (latched by an arm in it)."""
    glb = GlbCfg()
    for apply_cycle, _, value in bench.apply_log:
        if apply_cycle + 1 <= cycle:
            glb = value
    return glb.pack()


class ProbeBench:
    def __init__(self, dut, seed_name, n_ch=N_CH):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed_name)
        self.n_ch = n_ch
        self.covers = set()
        self.fmt = [TxFormat() for _ in range(n_ch)]
        self.sources = []
        self.ram = None
        self.inject = {}           # B response index in this segment -> AxiResp code
        self.b_seen = 0
        self._clear_logs()

    # The same as the four-channel bench's: they use only the attributes
    # both benches share.
    cover = TopBench.cover
    stalls = TopBench.stalls
    random_stalls = TopBench.random_stalls
    now = TopBench.now
    _since_release = TopBench._since_release
    input_cycle = TopBench.input_cycle
    rx_cycle = TopBench.rx_cycle
    out_cycle = TopBench.out_cycle
    cycle_now = TopBench.cycle_now
    set_arm = TopBench.set_arm
    set_format = TopBench.set_format
    wait_for = TopBench.wait_for
    clear_memory = TopBench.clear_memory

    def _clear_logs(self):
        self.t_release = None
        self.events = {}           # signal name -> [(time ns, value)]
        self.aw_trace = []         # (issue cycle, addr, beats)
        self.b_trace = []          # handshake cycle
        self.arm_log = []
        self.apply_log = []
        self.tx_log = [[] for _ in range(self.n_ch)]

    # ------------------------------------------------------------ set-up
    async def start(self, reset_cycles=5):
        dut = self.dut
        dut.rst_ni.value = 0
        for c in range(8):
            getattr(dut, f"line{c}_i").value = 1
            getattr(dut, f"glitch{c}_i").value = 0
        dut.cfg_i.value = pack_cfg([ChCfg() for _ in range(self.n_ch)], GlbCfg())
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
        self.ram.log.setLevel("WARNING")
        original_send = self.ram.b_channel.send

        async def send_with_injection(b_txn):
            # Error responses on chosen bursts, counted from reset release.
            if self.b_seen in self.inject:
                b_txn.bresp = AxiResp(self.inject[self.b_seen])
                self.log.info("injecting %s on response %d",
                              AxiResp(self.inject[self.b_seen]).name, self.b_seen)
            self.b_seen += 1
            await original_send(b_txn)

        self.ram.b_channel.send = send_with_injection
        self.sources = [UartSource(getattr(dut, f"line{c}_i"), baud=self.fmt[c].baud, bits=8,
                                   stop_bits=1) for c in range(self.n_ch)]
        for src in self.sources:
            src.log.setLevel("WARNING")
        await ClockCycles(dut.clk_i, reset_cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self._released()
        for name in ("rx_o", "trig_o", "ovf_o", "wrap_o", "busy_o", "bus_err_o", "wr_ptr_o",
                     "obs_wr_idle_o", "obs_ring_empty_o"):
            cocotb.start_soon(self._record(name))
        cocotb.start_soon(self._record_aw())
        cocotb.start_soon(self._record_b())
        await ClockCycles(dut.clk_i, 2)

    def _released(self):
        self.t_release = get_sim_time("ns")
        for name in list(self.events):
            self.events[name] = [(self.t_release, self.events[name][-1][1])] \
                if self.events[name] else []

    async def reset_in_operation(self, cycles=4):
        """Reset between edges; the cycle count and every log restart at release."""
        dut = self.dut
        await Timer(7, unit="ns")
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.arm_i.value = 0
        dut.cfg_apply_i.value = 0
        dut.rst_ni.value = 1
        events = self.events
        self._clear_logs()
        self.events = events
        self.b_seen = 0
        self._released()
        await ClockCycles(dut.clk_i, 2)

    async def _record(self, name):
        signal = getattr(self.dut, name)
        events = self.events.setdefault(name, [])
        while True:
            self.events[name].append((get_sim_time("ns"), int(signal.value)))
            await signal.value_change

    async def _record_aw(self):
        dut = self.dut
        while True:
            await dut.aw_count_o.value_change
            await ReadOnly()
            if int(dut.aw_count_o.value) == 0:
                continue
            # The counter and the copy of AWADDR/AWLEN load at the edge that
            # ends the cycle in which the burst was first presented.
            cycle = self.out_cycle(get_sim_time("ns")) - 1
            self.aw_trace.append((cycle, int(dut.aw_last_addr_o.value),
                                  int(dut.aw_last_len_o.value) + 1))

    async def _record_b(self):
        dut = self.dut
        while True:
            await dut.b_count_o.value_change
            if int(dut.b_count_o.value) == 0:
                continue
            self.b_trace.append(self.out_cycle(get_sim_time("ns")) - 1)

    # ------------------------------------------------------------ cycles
    def level(self, name, cycle):
        """A recorded output's value in a cycle of the current segment."""
        value = None
        for time_ns, v in self.events[name]:
            c = self.out_cycle(time_ns) if time_ns > self.t_release else 0
            if c <= cycle:
                value = v
            else:
                break
        return value

    def levels(self, name, end_cycle):
        return TopBench.out_levels(self, self.events[name], end_cycle)

    # ------------------------------------------------------------ stimulus
    async def apply(self, channels, glb):
        assert len(channels) == self.n_ch
        await TopBench.apply(self, channels, glb)

    def bit_ns(self, channel):
        return 1_000_000_000 // self.fmt[channel].baud

    async def send(self, channel, frames, gap_ns=0):
        """frames: [(data, kind)], kinds of top_bench.encode_frame; the line
        idles two bit times after a break so that BREAK_WAIT can end."""
        await TopBench.send(self, channel, frames, gap_ns)

    async def hold_low(self, channel, duration_ns):
        """Line low for duration_ns through the glitch XOR (a long break)."""
        await self.sources[channel].wait()
        sig = getattr(self.dut, f"glitch{channel}_i")
        self.tx_log[channel].append((self.now(), self.fmt[channel], 0, "long_break"))
        sig.value = 1
        await Timer(duration_ns, unit="ns")
        sig.value = 0

    async def wait_sources(self, max_cycles=400_000):
        await self.wait_for(lambda: all(s.idle() for s in self.sources), max_cycles,
                            "UART sources idle")

    async def wait_not_busy(self, max_cycles=40_000):
        await self.wait_for(lambda: int(self.dut.busy_o.value) == 0, max_cycles, "busy_o low")

    async def disarm_and_drain(self, max_cycles=40_000):
        await TopBench.disarm_and_drain(self, max_cycles)

    # ------------------------------------------------------------ prediction
    def transitions(self):
        per_ch = [[] for _ in range(self.n_ch)]
        level_at_release = None
        for time_ns, value in self.events["rx_o"]:
            if time_ns <= self.t_release:
                level_at_release = value
                continue
            for c in range(self.n_ch):
                per_ch[c].append((self.rx_cycle(time_ns), (value >> c) & 1))
        if level_at_release is not None:
            for c in range(self.n_ch):
                per_ch[c].insert(0, (1, (level_at_release >> c) & 1))
        return per_ch

    def predict(self, end_cycle=None, observed_mem=False):
        """Models over the current segment. observed_mem: feed the controller
        model the design's wr_idle/ring_empty (memory-paced, spec 7.2);
        otherwise both are 1, exact while every arm comes with busy_o low."""
        end_cycle = end_cycle or self.cycle_now()
        per_ch = self.transitions()
        applies = [(cycle + 1, chans, glb) for cycle, chans, glb in self.apply_log]

        def run_channels(ts_of, clears):
            frames_all, adopts_all, dropped_all = [], [], []
            for c in range(self.n_ch):
                model = rx_model.RxModel(OVERSAMPLE, ACC_W)
                cfgs = [(pend, chans[c]) for pend, chans, _ in applies]
                for pend, raw in cfgs:
                    model.set_cfg(pend, raw)
                # Each arm cycle drives ts_clear_i for three cycles (spec 4.4).
                frames = model.run(per_ch[c], end_cycle, ts_of, arm_cycles=clears)
                for frame in frames + model.dropped:
                    if hasattr(frame, "stop1_err"):
                        frame.framing1_err = frame.stop1_err
                trig_model.channel_hits(frames, model.adopt_cycles, cfgs, dropped=model.dropped,
                                        acc_w=ACC_W)
                frames_all.append(frames)
                dropped_all.append(model.dropped)
                adopts_all.append(model.adopt_cycles)
            run_channels.dropped = dropped_all
            return frames_all, adopts_all

        arm = [0] * (end_cycle + 1)
        for cycle, value in self.arm_log:
            for n in range(max(cycle, 0), end_cycle + 1):
                arm[n] = value
        glb_at = [GlbCfg()] * (end_cycle + 1)
        for pend, _, glb in applies:
            for n in range(max(pend, 0), end_cycle + 1):
                glb_at[n] = glb
        if observed_mem:
            wr_idle = self.levels("obs_wr_idle_o", end_cycle)
            ring_empty = self.levels("obs_ring_empty_o", end_cycle)
        else:
            wr_idle = ring_empty = [1] * (end_cycle + 1)
        bus_err = self.levels("bus_err_o", end_cycle)

        def chain(frames):
            return capture_chain(self.n_ch, frames, run_channels.dropped, arm, glb_at, wr_idle,
                                 ring_empty, bus_err, end_cycle)

        # The arm cycles (ts_clear, spec 4.4) decide which frames are dropped,
        # and the frames' hits and records move the arm cycles: iterate to a
        # fixed point.
        clears = []
        for _ in range(8):
            frames, _ = run_channels(lambda cyc: cyc, clears)
            ctrl_out, _, _ = chain(frames)
            found = [n for n, out in enumerate(ctrl_out) if out["arm_start"]]
            if found == clears:
                break
            clears = found
        else:
            raise AssertionError("prediction: arm cycles and dropped frames do not settle")
        ts = [out["ts"] for out in ctrl_out]
        frames, adopts = run_channels(lambda cyc: ts[cyc] if 0 <= cyc <= end_cycle else 0,
                                      clears)
        ctrl_out, pushes, _ = chain(frames)
        hit_mask = [0] * (end_cycle + 1)
        for c, chan_frames in enumerate(frames):
            for frame in chan_frames + run_channels.dropped[c]:
                if getattr(frame, "hit", frame.trigger) and 0 <= frame.strobe_cycle <= end_cycle:
                    hit_mask[frame.strobe_cycle] |= 1 << c
        pred = Prediction(self, frames, adopts, ctrl_out, end_cycle, pushes)
        pred.hit_mask = hit_mask
        pred.arm = arm
        return pred

    # ------------------------------------------------------------ memory
    def read_ring(self, glb, wr_ptr, wrapped):
        """Records in the memory ring in write order (oldest first)."""
        return TopBench.memory_records(self, glb.ring_base, glb.ring_size, wr_ptr, wrapped)

    def check_ring(self, glb, stream, wr_ptr, wrapped, what="session"):
        """The ring holds the tail of ``stream`` below wr_ptr_o (spec 8)."""
        base, size = glb.ring_base & ~7, glb.ring_size & ~7
        words = size // 8
        exp_wrapped = len(stream) >= words
        exp_ptr = base + 8 * (len(stream) % words)
        got = self.read_ring(glb, wr_ptr, wrapped)
        exp = stream[-words:] if exp_wrapped else stream
        if got != exp:
            self.report_mismatch(got, exp)
        assert got == exp, f"{what}: memory does not match the predicted records"
        assert wrapped == int(exp_wrapped), f"{what}: wrap_o {wrapped}, expected {int(exp_wrapped)}"
        assert wr_ptr == exp_ptr, f"{what}: wr_ptr_o {wr_ptr:#x}, expected {exp_ptr:#x}"
        self.log.info("%s: %d records in a ring of %d words, wrap %d", what, len(stream), words,
                      wrapped)
        return got

    def report_mismatch(self, got, exp):
        self.log.error("memory: %d records, prediction: %d", len(got), len(exp))
        for index, (g, e) in enumerate(zip(got, exp)):
            if g != e:
                self.log.error("first difference at %d: memory %s / predicted %s", index,
                               rec_str(g), rec_str(e))
                for k in range(max(0, index - 2), min(len(got), len(exp), index + 4)):
                    self.log.error("  %3d memory %s | predicted %s", k, rec_str(got[k]),
                                   rec_str(exp[k]))
                break

    def check_axi(self):
        TopBench.check_axi(self)
        if MAX_OUTSTANDING >= 2 and self.max_outstanding() >= 2:
            self.cover("cp_axi_two_outstanding")

    def max_outstanding(self):
        marks = sorted([(c, 1) for c, _, _ in self.aw_trace] + [(c, -1) for c in self.b_trace])
        level = best = 0
        for _, step in marks:
            level += step
            best = max(best, level)
        return best

    def responses(self, first=0, last=None):
        """[(B handshake cycle, beats)]: responses pair with bursts in order (one ID)."""
        last = last if last is not None else 1 << 62
        return [(b, self.aw_trace[k][2]) for k, b in enumerate(self.b_trace)
                if k < len(self.aw_trace) and first <= b <= last]

    def check_burst_rules(self, glb, first, last=None, start_off=0):
        """Every burst in [first, last] starts where the previous one ended and
        is no longer than the limit at its offset (spec 8). Returns the list
        of (issue cycle, addr, beats, limit)."""
        base, size = glb.ring_base & ~7, glb.ring_size & ~7
        off = start_off
        out = []
        for cycle, addr, beats in self.bursts_in(first, last):
            limit = burst_limit(glb, off)
            assert addr == base + off, (
                f"cycle {cycle}: burst at {addr:#x}, expected {base + off:#x}")
            assert 1 <= beats <= limit, (
                f"cycle {cycle}: burst of {beats} beats at {addr:#x}, limit {limit}")
            if limit < BURST_LEN and beats == limit:
                if (size - off) // 8 == limit:
                    self.cover("cp_axi_split_ring_end")
                else:
                    self.cover("cp_axi_split_4k")
            out.append((cycle, addr, beats, limit))
            off = (off + 8 * beats) % size
        return out

    def bursts_in(self, first, last=None):
        last = last if last is not None else 1 << 62
        return [b for b in self.aw_trace if first <= b[0] <= last]

    def check_trig(self, pred, first=0, last=None):
        last = last if last is not None else pred.end_cycle
        observed = self.levels("trig_o", pred.end_cycle)
        expected = [out["trig"] for out in pred.ctrl]
        for n in range(first, last + 1):
            assert observed[n] == expected[n], (
                f"cycle {n}: trig_o {observed[n]}, model {expected[n]}"
                f" (model rises at {[k for k in range(max(first, 1), last + 1) if expected[k] and not expected[k - 1]][:6]},"
                f" design at {[k for k in range(max(first, 1), last + 1) if observed[k] and not observed[k - 1]][:6]})")


__all__ = ["ProbeBench", "TxFormat", "AxiResp", "channel_cfg", "pattern_cfg", "stall_gen",
           "slow_gen", "blocked_gen", "burst_limit", "greedy_bursts", "rec_str", "GlbCfg", "ChCfg",
           "Record", "N_CH", "PRE_DEPTH", "BURST_LEN", "MAX_OUTSTANDING", "DEPTH"]
