"""T2 at the top level: all four channels at 8N2, 16x, with every sender off by
-2% or +2% from the configured rate, 2,000 random frames each, checked in
memory against the bytes sent: data, no error flags, count, timestamp order
and spacing.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "variants": [
        {"name": "sender_minus2", "parameters": {"OVERSAMPLE": 16}},
        {"name": "sender_plus2", "parameters": {"OVERSAMPLE": 16}},
    ],
    "timeout_s": 900,
}

import difflib
import math
import os

import cocotb
from cocotb.triggers import ClockCycles, Combine, First, Timer

from model.ot_types import PAR_NONE, GlbCfg, Record, baud_inc_for
from top_bench import OVERSAMPLE, PERIOD_NS, TopBench, TxFormat, channel_cfg, stall_gen

VARIANT = os.environ.get("OT_TEST_VARIANT", "sender_minus2")
N_CH = 4
FRAMES = 2000
NOMINAL_BAUD = 1_000_000
F_CLK = 50_000_000
FRAME_BITS = 11                      # start, 8 data, 2 stop
MAX_GAP_BITS = 2
# No wrap: the whole capture stays in memory in write order.
RING_BASE = 0x4000_0100
RING_WORDS = 8192
# pattern length 1 under mask 0 matches every good frame: the first good frame
# on any channel triggers, and pre_depth keeps the few records before it.
PRE_DEPTH_CFG = 32


def only(*variants, **kwargs):
    """Register the test in the named variant only, so that the two offsets
    build and run in parallel."""
    def wrap(function):
        return cocotb.test(**kwargs)(function) if VARIANT in variants else function
    return wrap


def sender_bit_ns(offset):
    """Whole-nanosecond bit time rounded away from nominal, so the offset is
    never smaller than asked."""
    exact = 1e9 / (NOMINAL_BAUD * (1 + offset))
    return math.ceil(exact) if offset < 0 else math.floor(exact)


def source_baud(bit_ns):
    """A baud value whose int(1e9 / baud) is bit_ns (UartSource truncates)."""
    baud = int(1e9 / (bit_ns + 0.5))
    assert int(1e9 / baud) == bit_ns
    return baud


def byte_errors(sent, got):
    """Frames not received exactly and cleanly, in order: a wrong byte, a flagged
    record, a missing or an extra record each count one."""
    want = [(data, True) for data in sent]
    have = [(rec.data, not (rec.parity_err or rec.framing_err or rec.brk or rec.lost))
            for rec in got]
    matcher = difflib.SequenceMatcher(None, want, have, autojunk=False)
    matched = sum(block.size for block in matcher.get_matching_blocks())
    return max(len(want), len(have)) - matched


async def t2_top(dut, offset, cover):
    bench = TopBench(dut, f"top-t2-sender-{'minus' if offset < 0 else 'plus'}-2-percent")
    rng = bench.rng
    bit_ns = sender_bit_ns(offset)
    baud_inc = baud_inc_for(NOMINAL_BAUD, OVERSAMPLE)
    rx_baud = F_CLK * baud_inc / (1 << 24) / OVERSAMPLE
    tx_baud = 1e9 / bit_ns
    exact = tx_baud / rx_baud - 1
    assert abs(exact) >= abs(offset) and (exact < 0) == (offset < 0)
    dut._log.info("sender bit %d ns (%.1f baud), receiver baud_inc %d (%.3f baud): "
                  "offset %+.4f%% (%+.4f%% from %d nominal)", bit_ns, tx_baud, baud_inc,
                  rx_baud, 100 * exact, 100 * (tx_baud / NOMINAL_BAUD - 1), NOMINAL_BAUD)
    tx_fmt = TxFormat(baud=source_baud(bit_ns), data_bits=8, parity=PAR_NONE, two_stop=1)
    for c in range(N_CH):
        bench.fmt[c] = tx_fmt
    await bench.start()
    # The receivers run at the nominal rate; only the senders are off.
    chans = [channel_cfg(tx_fmt, rx_baud=NOMINAL_BAUD, pat_len=1, pat_byte=[0, 0, 0, 0],
                         pat_mask=[0, 0, 0, 0]) for _ in range(N_CH)]
    glb = GlbCfg(ring_base=RING_BASE, ring_size=8 * RING_WORDS, pre_depth=PRE_DEPTH_CFG,
                 trig_mode=0, flush_timeout=0)
    # Light stalls on every AXI channel: the buffer's spare entries absorb them.
    bench.stalls(stall_gen(rng, 0.1), stall_gen(rng, 0.1), stall_gen(rng, 0.1))
    bench.clear_memory(RING_BASE, 8 * RING_WORDS)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    await bench.set_arm(1)
    # Start edges before the arm has taken effect would be dropped whole.
    await ClockCycles(dut.clk_i, 10)

    sent = [[rng.getrandbits(8) for _ in range(FRAMES)] for _ in range(N_CH)]
    gaps = [[0 if rng.random() < 0.5 else rng.randint(1, MAX_GAP_BITS * bit_ns)
             for _ in range(FRAMES)] for _ in range(N_CH)]

    async def sender(channel):
        for data, gap in zip(sent[channel], gaps[channel]):
            await bench.send(channel, [(data, "ok")], gap_ns=gap)

    budget_cycles = (FRAMES * (FRAME_BITS + MAX_GAP_BITS) * bit_ns) // PERIOD_NS * 5 // 4
    tasks = [cocotb.start_soon(sender(c)) for c in range(N_CH)]
    # Cycle watchdog as one timer of budget_cycles clock periods.
    await First(Combine(*tasks), Timer(budget_cycles * PERIOD_NS, unit="ns"))
    assert all(task.done() for task in tasks), \
        f"watchdog: senders not finished in {budget_cycles} cycles"
    # The last frame completes at its second stop sample, before the sender
    # is idle; the packer and buffer need a few more clocks.
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain(max_cycles=20000)

    assert int(dut.ovf_o.value) == 0, "ovf_o set with light stalls only"
    assert int(dut.bus_err_o.value) == 0, "bus_err_o set without error responses"
    bench.check_axi()
    total = N_CH * FRAMES
    wr_ptr = int(dut.wr_ptr_o.value)
    assert int(dut.wrap_o.value) == 0, "wrap_o set: the ring is larger than the capture"
    assert wr_ptr == RING_BASE + 8 * total, \
        f"wr_ptr_o {wr_ptr:#x}, expected {RING_BASE + 8 * total:#x} for {total} records"
    words = bench.memory_records(RING_BASE, 8 * RING_WORDS, wr_ptr, 0)
    records = [Record.unpack(word) for word in words]

    failures = []
    for c in range(N_CH):
        got = [rec for rec in records if rec.channel == c]
        errors = byte_errors(sent[c], got)
        dut._log.info("T2 top %+.4f%%: channel %d: %d byte errors in %d frames",
                      100 * exact, c, errors, FRAMES)
        if errors:
            failures.append(f"ch{c}: {errors} byte errors, {len(got)} records")
            bad = [(i, rec.data, sent[c][i] if i < FRAMES else None, rec.parity_err,
                    rec.framing_err, rec.brk) for i, rec in enumerate(got)
                   if i >= FRAMES or rec.data != sent[c][i] or rec.parity_err
                   or rec.framing_err or rec.brk][:8]
            dut._log.error("ch%d first differences (index, got, sent, P, F, B): %s", c, bad)
            continue
        if len(got) != FRAMES:
            failures.append(f"ch{c}: {len(got)} records, {FRAMES} sent")
            continue
        assert [rec.data for rec in got] == sent[c]
        flagged = [i for i, rec in enumerate(got) if rec.parity_err or rec.framing_err
                   or rec.brk or rec.lost or rec.lost_count or rec.gap]
        if flagged:
            failures.append(f"ch{c}: flags on records {flagged[:8]}")
        # Every frame is good, so the mask-0 pattern marks every record.
        untriggered = [i for i, rec in enumerate(got) if not rec.trigger]
        if untriggered:
            failures.append(f"ch{c}: trigger flag missing on records {untriggered[:8]}")
        stamps = [rec.ts for rec in got]
        if any(b <= a for a, b in zip(stamps, stamps[1:])):
            failures.append(f"ch{c}: timestamps not strictly increasing")
        # Start-edge spacing from the send times, to the clock on either side.
        starts = [bench.input_cycle(t) for t, _, _, _ in bench.tx_log[c]]
        skew = [i for i in range(1, FRAMES)
                if abs((stamps[i] - stamps[0]) - (starts[i] - starts[0])) > 1]
        if skew:
            i = skew[0]
            failures.append(f"ch{c}: {len(skew)} timestamps off the start edges, first at "
                            f"record {i}: {stamps[i] - stamps[0]} cycles after record 0, "
                            f"sent {starts[i] - starts[0]}")
    assert not failures, "; ".join(failures)
    bench.cover(cover)


@only("sender_minus2", timeout_time=60, timeout_unit="ms")
async def t2_top_sender_minus_2_percent(dut):
    """cp_rx_rate_minus2 (T2) at the top: four channels, senders 2% slow."""
    await t2_top(dut, -0.02, "cp_rx_rate_minus2")


@only("sender_plus2", timeout_time=60, timeout_unit="ms")
async def t2_top_sender_plus_2_percent(dut):
    """cp_rx_rate_plus2 (T2) at the top: four channels, senders 2% fast."""
    await t2_top(dut, +0.02, "cp_rx_rate_plus2")
