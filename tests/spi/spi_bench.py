"""Shared bench for the odeon_spi top-level tests: a waveform generator for
the four raw lines (transfers in every mode with chosen skew, partial words,
stray clock edges, chip-select glitches), a player, cocotbext-spi's SpiMaster
where its fixed timing fits, recording of every line change and output edge
by cycle, memory (AxiRamWrite with stalls and error injection), the model
chain (model/spi_model.py) and sigrok-cli's SPI decoder as the independent
check of the words in memory.
"""
import ast
import bisect
import itertools
import os
import random
import shutil
import subprocess
from types import SimpleNamespace

import cocotb
import cocotb.clock
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

from common import axi_stalls
from common.axi_stalls import stall_gen
from common.capture_memory import CaptureMemory
from model import spi_model
from model.ot_types import GlbCfg, TRIG_LEVEL, TRIG_PULSE
from model.spi_model import CS, MISO, MOSI, SCLK, BusCfg, SpiRecord, rec_str

if not hasattr(cocotb.clock, "BaseClock"):
    # cocotbext-spi 0.5.0 subclasses cocotb 1.x's BaseClock, which cocotb 2
    # removed; its SPI clock only keeps the signal from it.
    class _BaseClock:
        def __init__(self, signal):
            self.signal = signal
    cocotb.clock.BaseClock = _BaseClock
from cocotbext.spi import SpiConfig, SpiMaster  # noqa: E402

PERIOD_NS = 20
PERIOD_PS = PERIOD_NS * 1000
PARAMS = ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}"))
PRE_DEPTH = int(PARAMS.get("PRE_DEPTH", 32))
BURST_LEN = int(PARAMS.get("BURST_LEN", 16))
RESP_SLVERR, RESP_DECERR = 2, 3
LINE_NAMES = {SCLK: "spi_sclk", CS: "spi_cs", MOSI: "spi_mosi", MISO: "spi_miso"}
VCD_IDS = "!\"#$"
GLITCH_NAMES = {SCLK: "glitch_sclk_i", CS: "glitch_cs_i", MOSI: "glitch_mosi_i",
                MISO: "glitch_miso_i"}


def word_value(bits, lsb_first, width):
    """Numeric value of a word's bits (time order) as the spec places them:
    bit k at index k (LSB first) or width - 1 - k (MSB first)."""
    value = 0
    for k, bit in enumerate(bits):
        value |= bit << (k if lsb_first else width - 1 - k)
    return value


def split_words(bits, width):
    return [bits[i:i + width] for i in range(0, len(bits), width)]


def sample_cycle(bench, t_ns):
    """Cycle at whose end a raw change at t_ns is first sampled (rising edge
    k samples it and ends cycle k - 1)."""
    t_ps = int(round(t_ns * 1000))
    return int(t_ps - bench.t_release - PERIOD_PS // 2) // PERIOD_PS + 1


def mode0_transfer(wave, t_cs, first_edge, half, mosi_bits, miso_bits, skew=5):
    """Mode 0, CS active low, bit 0's data before the assertion, each later
    bit at the launch edge plus skew. Returns the sampling edge times and
    the release time."""
    wave.set(t_cs - 30, MOSI, mosi_bits[0])
    wave.set(t_cs - 30, MISO, miso_bits[0])
    wave.set(t_cs, CS, 0)
    samples = []
    for b in range(len(mosi_bits)):
        rise = first_edge + 2 * b * half
        if b:
            wave.set(rise - half + skew, MOSI, mosi_bits[b])
            wave.set(rise - half + skew, MISO, miso_bits[b])
        wave.set(rise, SCLK, 1)
        wave.set(rise + half, SCLK, 0)
        samples.append(rise)
    t_rel = samples[-1] + 2 * half
    wave.set(t_rel, CS, 1)
    return samples, t_rel


class Wave:
    """Line events for the player, in absolute ns. Tracks the levels it set
    so that only changes are emitted."""

    def __init__(self, t0, levels, edge_phase=10):
        self.t = t0
        # rising clock edges fall at times = edge_phase (mod 20 ns)
        self.edge_phase = edge_phase
        self.level = dict(levels)
        self.events = []          # (t ns, line, value)
        self.transfers = []       # per transfer: dict(mosi bits, miso bits, t_start, t_end)

    def ok(self, t):
        return (t - self.edge_phase) % PERIOD_NS != 0

    def nudge(self, t):
        return t if self.ok(t) else t + 1

    def set(self, t, line, value):
        t = self.nudge(t)
        if self.level[line] != value:
            self.level[line] = value
            self.events.append((t, line, value))

    def idle(self, ns):
        self.t += ns

    def transfer(self, cfg_mode, cs_pol, mosi_bits, miso_bits, half_ns, d_mosi=0, d_miso=0,
                 setup=None, hold=None, gap=60, cs_glitch=None, release_early=None):
        """One chip-select period: assertion, len(bits) SCLK cycles (two edges
        each), release. Each data bit changes at its sampling edge - half +
        d (its launch edge plus the skew d). cs_glitch: (after bit b, width
        ns): CS inactive for that long between bits b-1 and b. gap: CS
        inactive time after the release."""
        cpol, cpha = (cfg_mode >> 1) & 1, cfg_mode & 1
        active, inactive = cs_pol, 1 - cs_pol
        setup = half_ns if setup is None else setup
        hold = half_ns if hold is None else hold
        # The first data change (one phase before the first sampling edge,
        # plus the skew) may come before the assertion, not before now.
        early = setup + (cpha - 1) * half_ns + min(d_mosi, d_miso, 0)
        t_cs = self.nudge(self.t + max(0, -early))
        self.set(t_cs, CS, active)
        first_edge = t_cs + setup
        nbits = len(mosi_bits)
        # Move the clock (setup one ns longer) until no clock or data change
        # of this transfer falls on a rising clock edge.
        for _ in range(PERIOD_NS):
            times = [first_edge + j * half_ns + off for j in range(2 * nbits + 1)
                     for off in (0, d_mosi - half_ns * (1 - cpha), d_miso - half_ns * (1 - cpha),
                                 d_mosi + half_ns * cpha, d_miso + half_ns * cpha)]
            if all(self.ok(t) for t in times):
                break
            first_edge += 1
        samples = []
        for b in range(nbits):
            lead = first_edge + 2 * b * half_ns
            trail = lead + half_ns
            samp = trail if cpha else lead
            samples.append(samp)
        # data changes (launch + skew), then clock edges; sorted at the end
        for bits, line, skew in ((mosi_bits, MOSI, d_mosi), (miso_bits, MISO, d_miso)):
            for b, bit in enumerate(bits):
                self.events.append((samples[b] - half_ns + skew, line, bit))
                self.level[line] = bit
        for b in range(nbits):
            lead = first_edge + 2 * b * half_ns
            self.events.append((lead, SCLK, 1 - cpol))
            self.events.append((lead + half_ns, SCLK, cpol))
        self.level[SCLK] = cpol
        if cs_glitch is not None:
            after_bit, width = cs_glitch
            t_g = self.nudge(first_edge + 2 * after_bit * half_ns - half_ns // 2 - width // 2)
            width = self.nudge(t_g + width) - t_g
            self.events.append((t_g, CS, inactive))
            self.events.append((t_g + width, CS, active))
        t_last = first_edge + 2 * nbits * half_ns - half_ns
        t_rel = self.nudge(t_last + hold)
        self.events.append((t_rel, CS, inactive))
        self.level[CS] = inactive
        self.transfers.append({"mosi": list(mosi_bits), "miso": list(miso_bits),
                               "t_start": t_cs, "t_end": t_rel, "samples": samples,
                               "mode": cfg_mode})
        self.t = t_rel + gap
        return samples

    def stray(self, count, half_ns=40):
        """count SCLK edges while CS is inactive (level alternates)."""
        for _ in range(count):
            self.t = self.nudge(self.t + half_ns)
            self.set(self.t, SCLK, 1 - self.level[SCLK])
        self.t += half_ns

    def sorted_events(self):
        return sorted(self.events, key=lambda e: e[0])


class SpiBench(CaptureMemory):
    def __init__(self, dut, seed_name, record_lines=False):
        """record_lines: record the raw lines by their value changes (needed
        where something other than this bench's player and glitch injector
        drives them, the SpiMaster); otherwise the player records them."""
        self.dut = dut
        self.record_lines = record_lines
        self.glitches = 0
        self.log = dut._log
        self.rng = random.Random(seed_name)
        self.covers = set()
        self.t_release = None
        self.line_events = []      # (time ps, 4-bit lines_o)
        self.trig_events = []
        self.bus_err_events = []
        self.stray_events = []
        self.arm_log = []          # (cycle, value)
        self.apply_log = []        # (cycle, BusCfg, GlbCfg)
        self.inject = {}
        self.b_seen = 0
        self.ram = None
        self.levels = {SCLK: 0, CS: 1, MOSI: 1, MISO: 1}
        self.b_trace = []
        # (cycle, beats, resp) of every B handshake, in the cycle at whose
        # end it is taken; the burst's beats from its AW (one ID, in order)
        self.b_events = []
        self._aw_lens = []

    def lines_now(self):
        """The raw lines as driven now (drivers XOR glitches), 4 bits."""
        value = 0
        for line, level in self.levels.items():
            value |= (level & 1) << line
        return value ^ self.glitches

    def cover(self, name):
        if name not in self.covers:
            self.covers.add(name)
            self.log.info("cover: %s", name)

    # ------------------------------------------------------------ set-up
    async def start(self, reset_cycles=5, cs_idle=1):
        dut = self.dut
        dut.rst_ni.value = 0
        self.levels = {SCLK: 0, CS: cs_idle, MOSI: 1, MISO: 1}
        for line, name in LINE_NAMES.items():
            getattr(dut, name).value = self.levels[line]
        for name in GLITCH_NAMES.values():
            getattr(dut, name).value = 0
        dut.bus_cfg_i.value = BusCfg().flat()
        dut.glb_cfg_i.value = GlbCfg().pack()
        dut.cfg_apply_i.value = 0
        dut.arm_i.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_bid.value = 0
        dut.m_axi_bresp.value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
        self.attach_ram()
        await ClockCycles(dut.clk_i, reset_cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.t_release = get_sim_time("ps")
        if self.record_lines:
            cocotb.start_soon(self._record(dut.lines_o, self.line_events))
        else:
            self.line_events.append((self.t_release, self.lines_now()))
        cocotb.start_soon(self._record(dut.trig_o, self.trig_events))
        cocotb.start_soon(self._record(dut.bus_err_o, self.bus_err_events))
        cocotb.start_soon(self._record(dut.stray_cnt_o, self.stray_events))
        cocotb.start_soon(self._watch_handshakes())
        await ClockCycles(dut.clk_i, 2)

    async def _watch_handshakes(self):
        """AW and B handshakes, read at each falling edge (both sides drive
        only at rising edges, so these are the values the next one takes)."""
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
        """freed(n) for predict(): buffer entries the OKAY responses have
        freed by the start of cycle n (a response taken at the end of cycle
        c frees its burst's entries from cycle c + 1; spec 7.1: cp advances
        by a burst's length on its OKAY response). The model counts from
        each arm."""
        okay = [(c, beats) for c, beats, resp in self.b_events if resp in (0, 1)]
        assert all(beats is not None for _, beats in okay), "bench: a B response with no AW"
        cycles = [c for c, _ in okay]
        totals = list(itertools.accumulate(beats for _, beats in okay))

        def freed(n):
            count = bisect.bisect_left(cycles, n)
            return totals[count - 1] if count else 0
        return freed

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
        """Cycle at whose end an input set at a falling edge is sampled."""
        return int(t_ps - self.t_release) // PERIOD_PS

    def out_cycle(self, t_ps):
        """Cycle in which a flop output that changed at a rising edge holds it."""
        return int(t_ps - self.t_release - PERIOD_PS // 2) // PERIOD_PS + 1

    def edge_ps(self, k):
        """Time of rising edge k (k >= 1) of the current reset segment."""
        return self.t_release + PERIOD_PS // 2 + (k - 1) * PERIOD_PS

    def cycle_now(self):
        return self.input_cycle(get_sim_time("ps"))

    # ------------------------------------------------------------ stimulus
    async def apply(self, bus, glb):
        await FallingEdge(self.dut.clk_i)
        await self._apply_now(bus, glb)

    async def apply_in(self, cycle, bus, glb):
        """cfg_apply_i high in exactly this cycle."""
        while self.cycle_now() < cycle:
            await FallingEdge(self.dut.clk_i)
        assert self.cycle_now() == cycle, "bench: the apply cycle passed"
        await self._apply_now(bus, glb)

    async def _apply_now(self, bus, glb):
        """cfg_apply_i high in the cycle that this falling edge is in."""
        dut = self.dut
        dut.bus_cfg_i.value = bus.flat()
        dut.glb_cfg_i.value = glb.pack()
        dut.cfg_apply_i.value = 1
        self.apply_log.append((self.cycle_now(), bus.copy(), GlbCfg(**vars(glb))))
        await FallingEdge(dut.clk_i)
        dut.cfg_apply_i.value = 0

    async def apply_burst(self, configs):
        """cfg_apply_i high for len(configs) consecutive cycles, a new cfg_i
        in each (the latest apply wins, spec 2.2)."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        for bus, glb in configs:
            dut.bus_cfg_i.value = bus.flat()
            dut.glb_cfg_i.value = glb.pack()
            dut.cfg_apply_i.value = 1
            self.apply_log.append((self.cycle_now(), bus.copy(), GlbCfg(**vars(glb))))
            await FallingEdge(dut.clk_i)
        dut.cfg_apply_i.value = 0

    async def set_arm(self, value):
        await FallingEdge(self.dut.clk_i)
        self.dut.arm_i.value = value
        self.arm_log.append((self.cycle_now(), value))

    def wave(self, lead_ns=40):
        """A Wave starting lead_ns from now, at whole ns, off the rising edges."""
        t0 = int(self.now_ns()) + lead_ns
        return Wave(t0, self.levels, (self.t_release // 1000 + PERIOD_NS // 2) % PERIOD_NS)

    async def play(self, wave):
        """Drive the wave's events at their times (ns). A line change may not
        fall on a rising clock edge (its first sampling edge would be a race)."""
        dut = self.dut
        handles = {line: getattr(dut, name) for line, name in LINE_NAMES.items()}
        for t, line, value in wave.sorted_events():
            t_ps = int(round(t * 1000))
            assert (t_ps - self.t_release - PERIOD_PS // 2) % PERIOD_PS != 0, \
                f"bench: line change at {t} ns falls on a rising clock edge"
            now = get_sim_time("ps")
            assert t_ps >= now, f"bench: event at {t} ns is in the past ({now} ps)"
            if t_ps > now:
                await Timer(t_ps - now, unit="ps")
            handles[line].value = value
            self.levels[line] = value
            if not self.record_lines:
                self.line_events.append((t_ps, self.lines_now()))
        for line in self.levels:
            self.levels[line] = wave.level[line]
        # then the wave's trailing idle time
        now = get_sim_time("ps")
        if wave.t * 1000 > now:
            await Timer(int(wave.t * 1000 - now), unit="ps")

    def _off_edge(self, t_ps):
        return t_ps + 1000 if (t_ps - self.t_release - PERIOD_PS // 2) % PERIOD_PS == 0 \
            else t_ps

    async def glitch(self, line, delay_ns, width_ns):
        """A pulse on one raw line (XOR), starting delay_ns from now; its
        edges are kept off the rising clock edges."""
        sig = getattr(self.dut, GLITCH_NAMES[line])
        now = int(get_sim_time("ps"))
        t_on = self._off_edge(now + delay_ns * 1000)
        t_off = self._off_edge(t_on + width_ns * 1000)
        await Timer(t_on - now, unit="ps")
        sig.value = 1
        self.glitches |= 1 << line
        if not self.record_lines:
            self.line_events.append((t_on, self.lines_now()))
        await Timer(t_off - t_on, unit="ps")
        sig.value = 0
        self.glitches &= ~(1 << line)
        if not self.record_lines:
            self.line_events.append((t_off, self.lines_now()))

    def spi_master(self, mode, width, lsb_first, cs_pol, freq):
        """cocotbext-spi's SpiMaster on the harness lines. Its MOSI changes on
        the launch edge itself (skew 0) and it drives no MISO: the harness's
        MISO input is the bench's. The master's read-back of MISO uses the
        cocotb 1.x ``.value.integer``; a view of the bench's MISO level
        stands in for it."""
        dut = self.dut
        bench = self

        class _MisoView:
            @property
            def value(self):
                return SimpleNamespace(integer=int(dut.spi_miso.value))

            def setimmediatevalue(self, value):
                dut.spi_miso.value = value
                bench.levels[MISO] = value

        bus = SimpleNamespace(sclk=dut.spi_sclk, mosi=dut.spi_mosi, miso=_MisoView(),
                              cs=dut.spi_cs)
        cfg = SpiConfig(word_width=width, sclk_freq=freq, cpol=bool(mode & 2),
                        cpha=bool(mode & 1), msb_first=not lsb_first, frame_spacing_ns=400,
                        data_output_idle=1, cs_active_low=not cs_pol)
        master = SpiMaster(bus, cfg)
        master.log.setLevel("WARNING")
        return master

    async def wait_for(self, cond, max_cycles, what):
        for _ in range(max_cycles):
            if cond():
                return
            await RisingEdge(self.dut.clk_i)
        assert cond(), \
            f"cycle {self.cycle_now()}: watchdog, {what} not reached in {max_cycles} cycles"

    async def disarm_and_drain(self, max_cycles=200000):
        await self.set_arm(0)
        await ClockCycles(self.dut.clk_i, 2)
        await self.wait_for(lambda: int(self.dut.busy_o.value) == 0, max_cycles, "busy_o low")
        await ClockCycles(self.dut.clk_i, 4)

    # ------------------------------------------------------------ prediction
    def raw_at_edges(self, end_cycle):
        """Raw 4-bit line value sampled by each rising edge 1..end_cycle."""
        events = [(t, v) for t, v in self.line_events]
        out = [0xF] * (end_cycle + 1)
        index = 0
        level = None
        for t, v in events:
            if t <= self.t_release:
                level = v
        # the first event after release
        while index < len(events) and events[index][0] <= self.t_release:
            index += 1
        for k in range(1, end_cycle + 1):
            edge = self.edge_ps(k)
            while index < len(events) and events[index][0] < edge:
                level = events[index][1]
                index += 1
            if index < len(events) and events[index][0] == edge:
                raise AssertionError(f"bench: a line changed exactly on rising edge {k}")
            out[k] = level
        return out

    def out_levels(self, events, end_cycle):
        values = [0] * (end_cycle + 1)
        marks = []
        for t, value in events:
            cycle = max(self.out_cycle(t), 0) if t > self.t_release else 0
            marks.append((cycle, value))
        marks.sort(key=lambda item: item[0])
        index, current = 0, 0
        for cycle in range(end_cycle + 1):
            while index < len(marks) and marks[index][0] <= cycle:
                current = marks[index][1]
                index += 1
            values[cycle] = current
        return values

    def predict(self, end_cycle=None, bus_err_from_design=False, freed=None):
        """Run the model chain over the current reset segment. freed(cycle):
        buffer entries freed by OKAY responses by the start of that cycle,
        counted from the arm or from any earlier point (None: the memory
        keeps up, the buffer never fills); ``okay_freed()`` gives it from
        the responses seen."""
        end_cycle = end_cycle or self.cycle_now()
        if os.environ.get("SPI_BENCH_DUMP"):
            import pickle
            with open(os.path.join(build_dir(), "predict_inputs.pkl"), "wb") as dump:
                pickle.dump({"line_events": self.line_events, "t_release": self.t_release,
                             "apply_log": self.apply_log, "arm_log": self.arm_log,
                             "end_cycle": end_cycle, "trig_events": self.trig_events}, dump)
        raw = self.raw_at_edges(end_cycle)
        sync = spi_model.sync_lines(raw, end_cycle)
        applies = {cycle: (bus, glb) for cycle, bus, glb in self.apply_log}
        arm = [0] * (end_cycle + 1)
        for cycle, value in self.arm_log:
            for n in range(max(cycle, 0), end_cycle + 1):
                arm[n] = value
        bus_err = self.out_levels(self.bus_err_events, end_cycle) if bus_err_from_design \
            else None
        chain = spi_model.SpiChain(PRE_DEPTH)
        outs, words, pushes = chain.run(sync, applies, arm, end_cycle, freed=freed,
                                        bus_err=bus_err)
        pred = SimpleNamespace(outs=outs, words=words, pushes=pushes, sync=sync,
                               end_cycle=end_cycle,
                               sessions=spi_model.sessions_of(outs, pushes, PRE_DEPTH,
                                                              chain.retained))
        return pred

    # ------------------------------------------------------------ checks
    def report_mismatch(self, got, exp):
        self.log.error("memory: %d records, model: %d", len(got), len(exp))
        shown = 0
        for index, (g, e) in enumerate(zip(got, exp)):
            if g != e:
                self.log.error("record %d: memory %s / model %s", index, rec_str(g), rec_str(e))
                shown += 1
                if shown >= 6:
                    break

    def check_axi(self):
        violations = int(self.dut.axi_violations_o.value)
        assert violations == 0, f"{violations} AXI protocol violations (see the simulator log)"

    def check_trig(self, pred, first=0, last=None):
        last = last if last is not None else pred.end_cycle
        observed = self.out_levels(self.trig_events, pred.end_cycle)
        expected = [out["trig"] for out in pred.outs]
        for n in range(first, last + 1):
            if observed[n] != expected[n]:
                rises_m = [k for k in range(max(first, 1), last + 1)
                           if expected[k] and not expected[k - 1]][:6]
                rises_d = [k for k in range(max(first, 1), last + 1)
                           if observed[k] and not observed[k - 1]][:6]
                raise AssertionError(f"cycle {n}: trig_o {observed[n]}, model {expected[n]} "
                                     f"(model rises at {rises_m}, design at {rises_d})")
        return observed

    def check_stray(self, pred, first=0):
        observed = self.out_levels(self.stray_events, pred.end_cycle)
        for n in range(first, pred.end_cycle + 1):
            assert observed[n] == pred.outs[n]["stray_cnt"], (
                f"cycle {n}: stray_cnt_o {observed[n]}, model {pred.outs[n]['stray_cnt']}")

    # ------------------------------------------------------------ sigrok
    def _write_vcd(self, path, t_from_ps, t_to_ps):
        """The raw lines from t_from_ps to t_to_ps as a VCD at 1 ns; sample 0
        is t_from_ps."""
        level = 0xF
        changes = []
        for t, v in self.line_events:
            if t <= t_from_ps:
                level = v
            elif t_to_ps is None or t <= t_to_ps:
                changes.append((t, v))
        base_ns = t_from_ps // 1000
        with open(path, "w") as vcd:
            vcd.write("$timescale 1 ns $end\n$scope module tb $end\n"
                      "$var wire 1 ! sclk $end\n$var wire 1 \" cs $end\n"
                      "$var wire 1 # mosi $end\n$var wire 1 $ miso $end\n"
                      "$upscope $end\n$enddefinitions $end\n")
            vcd.write("#0\n" + "".join(f"{(level >> i) & 1}{VCD_IDS[i]}\n" for i in range(4)))
            prev = level
            last_t = 0
            for t, v in changes:
                assert t % 1000 == 0, "bench: the VCD dump needs line changes on whole ns"
                tn = t // 1000 - base_ns
                diff = "".join(f"{(v >> i) & 1}{VCD_IDS[i]}\n" for i in range(4)
                               if ((v ^ prev) >> i) & 1)
                if diff:
                    vcd.write(f"#{tn}\n{diff}")
                prev = v
                last_t = tn
            vcd.write(f"#{last_t + 1000}\n")
        return base_ns

    @staticmethod
    def _sigrok_run(exe, path, settings, base_ns):
        """One sigrok-cli run over one dump: per setting an instance with
        MOSI and one with MISO as its data line. Returns per instance
        {sample ns: value}."""
        cmd = [exe, "-I", "vcd", "-i", path]
        for mode, width, lsb_first, cs_pol in settings:
            common = (f":cpol={(mode >> 1) & 1}:cpha={mode & 1}:wordsize={width}"
                      f":bitorder={'lsb-first' if lsb_first else 'msb-first'}"
                      f":cs_polarity={'active-high' if cs_pol else 'active-low'}")
            # Each data line as the MOSI of its own instance: one annotation class.
            cmd += ["-P", "spi:clk=sclk:cs=cs:mosi=mosi" + common,
                    "-P", "spi:clk=sclk:cs=cs:mosi=miso" + common]
        cmd += ["-A", "spi=mosi-data", "--protocol-decoder-samplenum"]
        out = subprocess.run(cmd, capture_output=True, text=True, timeout=600,
                             check=True).stdout
        found = [dict() for _ in range(2 * len(settings))]
        for line in out.splitlines():
            span, _, ann = line.partition(" ")
            inst, _, value = ann.partition(": ")
            try:
                start, _end = (int(x) for x in span.split("-"))
                index = int(inst.rsplit("-", 1)[1]) - 1
            except ValueError:
                continue
            found[index][start + base_ns] = int(value.strip(), 16)
        return found

    def sigrok_words(self, settings, per_window=False):
        """Decode the raw lines with sigrok-cli's SPI decoder. settings:
        [(mode, width, lsb_first, cs_pol, t_from_ps, t_to_ps)]. One run with
        two instances per setting over one dump of the reset segment, or
        (per_window) one run per setting over a dump of its window alone,
        which is faster for long windows. Returns per setting [(sample ns of
        the word's first bit, mosi, miso)] of the full words starting in its
        window."""
        exe = shutil.which("sigrok-cli")
        assert exe, "sigrok-cli not found: the independent decode cannot run"
        if per_window:
            found = []
            for index, (mode, width, lsb, cs_pol, t_from, t_to) in enumerate(settings):
                path = os.path.join(build_dir(), f"spi_lines_{index}.vcd")
                base_ns = self._write_vcd(path, t_from, t_to)
                found += self._sigrok_run(exe, path, [(mode, width, lsb, cs_pol)], base_ns)
        else:
            path = os.path.join(build_dir(), "spi_lines.vcd")
            base_ns = self._write_vcd(path, self.t_release, None)
            found = self._sigrok_run(exe, path, [s[:4] for s in settings], base_ns)
        result = []
        for i, (_, _, _, _, t_from, t_to) in enumerate(settings):
            mosi, miso = found[2 * i], found[2 * i + 1]
            starts = sorted(t for t in set(mosi) | set(miso)
                            if t_from / 1000 <= t <= t_to / 1000)
            result.append([(t, mosi.get(t), miso.get(t)) for t in starts])
        return result

    def sigrok_check(self, records, settings, ts_to_ns, per_window=False):
        """Every full word in memory whose first sampling edge lies in a
        setting's window must be a word sigrok decodes at that edge (within a
        clock) with the same MOSI and MISO data, and every word sigrok
        decodes there must be in memory. sigrok drops a word cut by a
        chip-select change, so partial words are not compared (they are
        compared with what was sent instead). ts_to_ns(ts): the raw time
        (ns) that a record's timestamp names, to within half a clock."""
        decoded_all = self.sigrok_words(settings, per_window)
        recs = [SpiRecord.unpack(r) for r in records]
        matched_total = 0
        for (mode, width, lsb, cs_pol, t_from, t_to), decoded in zip(settings, decoded_all):
            full = {}
            for rec in recs:
                t_ns = ts_to_ns(rec.ts)
                if rec.partial or not t_from / 1000 <= t_ns <= t_to / 1000:
                    continue
                full.setdefault(rec.ts, {})[rec.line] = rec.data
            unmatched = []
            used = set()
            for ts, lines in sorted(full.items()):
                t_ns = ts_to_ns(ts)
                cand = [d for d in decoded if abs(d[0] - t_ns) <= PERIOD_NS]
                if not cand:
                    unmatched.append((ts, lines, "no sigrok word near"))
                    continue
                used.add(cand[0][0])
                for line, data in lines.items():
                    if (cand[0][1] if line == 0 else cand[0][2]) != data:
                        unmatched.append((ts, lines, cand[0]))
                        break
            extra = [d for d in decoded if d[0] not in used]
            assert not unmatched, (f"mode {mode} width {width} lsb {lsb} cs_pol {cs_pol}: "
                                   f"sigrok-cli disagrees with memory: {unmatched[:5]}")
            assert not extra, (f"mode {mode} width {width} lsb {lsb} cs_pol {cs_pol}: sigrok "
                               f"words not in memory: {extra[:5]}")
            matched_total += len(full)
        self.log.info("sigrok-cli agrees on %d full words over %d settings", matched_total,
                      len(settings))
        return matched_total


def build_dir():
    module = os.environ.get("COCOTB_TEST_MODULES", "spi").split(",")[0]
    variant = os.environ.get("OT_TEST_VARIANT", "default")
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    build_root = os.environ.get("OT_BUILD_DIR", os.path.join(root, "build"))
    path = os.path.join(build_root, "test", f"{module}.{variant}")
    os.makedirs(path, exist_ok=True)
    return path


__all__ = ["SpiBench", "Wave", "BusCfg", "GlbCfg", "SpiRecord", "word_value", "split_words",
           "stall_gen", "TRIG_LEVEL", "TRIG_PULSE", "RESP_SLVERR", "RESP_DECERR", "PRE_DEPTH",
           "rec_str"]
