"""Frames across an arm (spec 4.4) at the top level: on every channel a frame
starts before the arm takes effect and ends after it, some completing a
pattern; none gives a record or fires trig_o, and every channel's records
are in timestamp order and count from the arm. Logs "cover: cp_arm_across_frame".
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 600,
}

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from model.ot_types import PAR_EVEN, PAR_NONE, PAR_ODD, TRIG_LEVEL, GlbCfg, Record
from top_bench import PERIOD_NS, PRE_DEPTH, TopBench, TxFormat, channel_cfg, encode_frame

FORMATS = [TxFormat(1_000_000, 8, PAR_NONE, 0), TxFormat(500_000, 8, PAR_EVEN, 1),
           TxFormat(500_000, 7, PAR_ODD, 0), TxFormat(1_250_000, 9, PAR_NONE, 1)]
# Channel 0 triggers on 0x41 alone, channel 1 on 0x22, channel 3 on 0x0AA then
# 0x155; channel 2 on a break. Filler bytes avoid every pattern byte.
PATTERNS = {0: ([0x41], [0xFF]), 1: ([0x22], [0xFF]), 3: ([0x0AA, 0x155], [0x1FF, 0x1FF])}
FILLER = [0x13, 0x2C, 0x35, 0x4E, 0x57, 0x68, 0x1B, 0x66]
# Per session and channel: the byte of the frame across the arm and where the
# arm falls in it, in bit times from its start edge (filtered start about
# 0.19 bit after the edge; stop strobe about 0.69 bit into the first stop bit).
SESSIONS = [
    {0: (0x41, 5.3),      # in the data bits; would match: strobe after the arm
     1: (0x22, 11.4),     # 8E2: in the second stop bit, after a matching strobe
     2: (0x35, 0.1),      # between the start edge and the filtered start
     3: (0x155, 10.3)},   # 9N2: in the first stop bit, before a strobe that would match
    {0: (0x41, 9.3),      # in the stop bit before the strobe; would match
     1: (0x22, 3.5),      # in the data bits; would match
     2: (0x4E, 8.4),      # 7O1: in the parity bit
     3: (0x2C, 0.12)},    # between the start edge and the filtered start
]
LEAD_NS = 60_000          # from the first sends to the arm
WATCHDOG_CYCLES = 200_000


def bit_ns(fmt):
    return 1_000_000_000 // fmt.baud


def frame_bits(fmt):
    return 1 + fmt.data_bits + (fmt.parity != PAR_NONE) + 1 + fmt.two_stop


def grid(time_ns):
    """Whole clock periods: line changes keep the phase of the first send."""
    return int(round(time_ns / PERIOD_NS)) * PERIOD_NS


def line_cycle(bench, time_ns):
    """The cycle whose starting edge first samples a change a sender made at
    time_ns: the harness retimes the lines to the next falling edge."""
    periods = -(-int(time_ns - bench.t_release) // PERIOD_NS)
    return bench.rx_cycle(bench.t_release + periods * PERIOD_NS)


async def send_at(bench, channel, start_ns, frames):
    delay = start_ns - bench.now()
    assert delay > 0, f"ch{channel}: send planned {-delay} ns in the past"
    await Timer(delay, unit="ns")
    await bench.send(channel, frames)


async def session(bench, index, glb):
    """One arm with a frame across it on every channel, traffic, a trigger, a
    disarm; returns (arm request time, per channel the tx_log index of the
    frame across the arm, per channel the tx_log index of the first frame
    after the arm)."""
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    base = bench.now()
    arm_ns = base + LEAD_NS                  # a falling edge: set_arm drives arm_i there
    across, after = {}, {}
    tasks = []
    for c, (data, position) in SESSIONS[index].items():
        fmt = bench.fmt[c]
        start = base + 13 + grid(LEAD_NS - position * bit_ns(fmt))
        frames = []
        if index == 0 and c == 3:
            # The first pattern byte completes before the arm: it stays in the
            # history, which the dropped frame after it does not change.
            frames.append((start - grid((frame_bits(fmt) + 3) * bit_ns(fmt)), [(0x0AA, "ok")]))
        frames.append((start, [(data, "ok")]))
        across[c] = len(bench.tx_log[c]) + len(frames) - 1

        async def sender(c=c, frames=frames):
            for start_ns, items in frames:
                await send_at(bench, c, start_ns, items)
        tasks.append(cocotb.start_soon(sender()))
    await Timer(arm_ns - bench.now() - PERIOD_NS // 2, unit="ns")
    await bench.set_arm(1)
    assert bench.now() == arm_ns, f"arm_i set at {bench.now()} ns, planned {arm_ns} ns"
    for task in tasks:
        await task
    # After the arm: the trigger frame first where the session has one on that
    # channel, then filler on every channel.
    tasks = []
    for c in range(4):
        after[c] = len(bench.tx_log[c])
        frames = [(FILLER[(c + k) % len(FILLER)] & ((1 << bench.fmt[c].data_bits) - 1), "ok")
                  for k in range(5)]
        if index == 0 and c == 3:
            frames.insert(0, (0x155, "ok"))     # completes 0x0AA 0x155: the trigger
        if index == 1 and c == 2:
            frames.insert(2, (0, "break"))      # the trigger of the second session
        tasks.append(cocotb.start_soon(bench.send(c, frames, gap_ns=bit_ns(bench.fmt[c]))))
    for task in tasks:
        await task
    await ClockCycles(dut.clk_i, 200)
    await bench.disarm_and_drain(WATCHDOG_CYCLES)
    return arm_ns, across, after


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_arm_across_frame(dut):
    """Two arms, each with a frame across it on every channel: in the data
    bits, between the start edge and the filtered start, in the parity bit,
    in the first stop bit before the strobe and in the second stop bit
    after it; several complete a pattern. Memory and trig_o against the
    models, and against the bytes sent: exactly the frames whose start edge
    follows the arm are recorded, with timestamps counting from it.
    Cover points: cp_arm_across_frame."""
    bench = TopBench(dut, "top-arm-across-frame")
    for c, fmt in enumerate(FORMATS):
        bench.fmt[c] = fmt
    await bench.start()
    chans = []
    for c, fmt in enumerate(FORMATS):
        pat, mask = PATTERNS.get(c, ([], []))
        chans.append(channel_cfg(fmt, pat_len=len(pat), pat_byte=pat + [0] * (4 - len(pat)),
                                 pat_mask=mask + [0] * (4 - len(mask)), trig_break_en=int(c == 2)))
    # Every record of a session fits the pre-trigger ring and the memory ring.
    glb = GlbCfg(ring_base=0x0C00_0000, ring_size=8 * 256, pre_depth=PRE_DEPTH,
                 trig_mode=TRIG_LEVEL, flush_timeout=30)
    bench.random_stalls(0.2, 0.2, 0.2)
    await bench.apply(chans, glb)
    await ClockCycles(dut.clk_i, 5)
    for index in range(len(SESSIONS)):
        bench.clear_memory(glb.ring_base, glb.ring_size)
        arm_ns, across, after = await session(bench, index, glb)
        pred = bench.predict()
        assert len(pred.sessions) == index + 1, f"{len(pred.sessions)} arms predicted"
        sess = pred.sessions[-1]
        arm = sess.arm_cycle
        # The idle controller takes the arm as soon as arm_i is seen high.
        assert arm - bench.input_cycle(arm_ns) in (0, 1), f"arm in cycle {arm}"
        assert sess.trigger_cycle is not None, f"session {index}: no trigger"
        records = bench.check_session(sess, glb)
        bench.check_trig(pred, first=arm)
        bench.check_axi()
        observed_trig = bench.out_levels(bench.trig_events, pred.end_cycle)
        recs = [Record.unpack(value) for value in records]
        for c in range(4):
            fmt = bench.fmt[c]
            mine = [rec for rec in recs if rec.channel == c]
            log = bench.tx_log[c]
            edge_of = {line_cycle(bench, t): (data, kind) for t, _, data, kind in log}
            # The frame across the arm: its start edge on rx_i before the arm,
            # its end after it (by construction), no record, and the model
            # drops it too.
            t_across, _, data_across, _ = log[across[c]]
            edge = line_cycle(bench, t_across)
            end = line_cycle(bench, t_across + frame_bits(fmt) * bit_ns(fmt))
            assert edge < arm < end, f"ch{c}: frame {edge}..{end} is not across the arm {arm}"
            dropped = [f for f in pred.dropped[c] if f.start_cycle <= arm <= f.line_done_cycle
                       or f.edge_cycle <= arm < f.start_cycle]
            assert [f.data for f in dropped] == [data_across], (
                f"ch{c}: model drops {[(f.data, f.start_cycle) for f in dropped]}")
            # Timestamps count from the arm: a record's start edge (rx_i first
            # sampled low) is in cycle arm + 2 + ts, and a frame was sent there.
            stamps = [rec.ts for rec in mine]
            assert stamps == sorted(stamps) and len(set(stamps)) == len(stamps), \
                f"ch{c}: records not in timestamp order: {stamps}"
            for rec in mine:
                sent = edge_of.get(arm + 2 + rec.ts)
                assert sent is not None, (
                    f"ch{c}: record ts {rec.ts} (edge in cycle {arm + 2 + rec.ts}) has no frame "
                    f"sent there after the arm in cycle {arm}")
                want = 0 if sent[1] == "break" else sent[0] & ((1 << fmt.data_bits) - 1)
                assert rec.data == want, f"ch{c}: record ts {rec.ts} data {rec.data:#x}, sent {want:#x}"
                assert arm + 2 + rec.ts > edge, f"ch{c}: a record from before the arm"
            # From the bytes sent: one record per frame sent after the arm.
            want = [0 if kind == "break" else data & ((1 << fmt.data_bits) - 1)
                    for _, _, data, kind in log[after[c]:]]
            assert [rec.data for rec in mine] == want, (
                f"ch{c}: records {[hex(r.data) for r in mine]}, sent after the arm "
                f"{[hex(d) for d in want]}")
            for frame in dropped:
                # No trigger from it: trig_o low until the session's own trigger.
                if frame.trigger:
                    assert frame.strobe_cycle < arm, f"ch{c}: dropped frame with a hit after the arm"
        first_rise = next(n for n in range(arm, pred.end_cycle + 1) if observed_trig[n])
        assert first_rise == sess.trigger_cycle + 1, (
            f"session {index}: trig_o rose in cycle {first_rise}, trigger event in "
            f"{sess.trigger_cycle}")
        trig_frames = [rec for rec in recs if rec.trigger]
        want_trig = [(3, 0x155)] if index == 0 else [(2, 0)]
        assert [(r.channel, r.data) for r in trig_frames] == want_trig, \
            f"session {index}: trigger records {[(r.channel, hex(r.data)) for r in trig_frames]}"
        matching = sum(1 for c, (data, _) in SESSIONS[index].items()
                       if c in PATTERNS and data == PATTERNS[c][0][-1])
        dut._log.info("session %d: arm in cycle %d, %d frames across it dropped (%d would "
                      "match), %d records, trigger in cycle %d", index, arm, 4, matching,
                      len(recs), sess.trigger_cycle)
    bench.stalls()
    bench.cover("cp_arm_across_frame")
