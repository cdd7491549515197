"""flush_timeout while armed and triggered (spec 8): a short burst goes only
after flush_timeout cycles with records waiting and no burst issued, a full
burst never waits for it, FLUSH sends the rest at once, and 0 means at once.
Checked from the AXI trace against the packer model's push cycles.
"""
BUILD = {
    "toplevel": "tb_odeon_trig",
    "sources": ["rtl/uart/odeon_trig.f", "tests/top/tb_odeon_trig.sv"],
    "timeout_s": 300,
    "variants": [
        {"name": "default"},
        {"name": "burst4", "parameters": {"BURST_LEN": 4}},
    ],
}

import cocotb
from cocotb.triggers import ClockCycles, Timer

from model.ot_types import PAR_NONE, Record
from probe_bench import GlbCfg, ProbeBench, TxFormat, burst_limit, channel_cfg, pattern_cfg
from probe_capture import good_frames

TRIG = 0xE1
LATENCY_MAX = 3     # cycles of pipeline the spec leaves open between a count and AWVALID


def simulate_writer(glb, trigger_cycle, flush_from, end, ring_at, timeout, delay_short,
                    delay_full):
    """Burst issue decisions of spec 8 with a memory that never stalls:
    [(cycle, off, beats)]. ring_at(n): records in the buffer in cycle n."""
    size = glb.ring_size & ~7
    out, claimed, off, start = [], 0, 0, None
    last_issue = -10
    n = trigger_cycle + 1
    while n <= end:
        waiting = ring_at(n) - claimed
        if waiting <= 0:
            start = None
            n += 1
            continue
        if start is None:
            start = n
        limit = burst_limit(glb, off)
        beats = 0
        if n >= flush_from:
            if n - max(flush_from, last_issue + 1) >= 0:
                beats = min(limit, waiting)
        elif waiting >= limit and n - start >= 0:
            beats = limit
        elif n - start >= timeout:
            beats = waiting
        if beats:
            issue = n + (delay_full if beats == limit else delay_short)
            out.append((issue, off, beats))
            claimed += beats
            off = (off + 8 * beats) % size
            last_issue = n
            start = None
        n += 1
    return out


async def send_at(bench, channel, delay_ns, frames):
    if delay_ns:
        await Timer(delay_ns, unit="ns")
    await bench.send(channel, frames)


@cocotb.test()
async def test_flush_timeout(dut):
    """Three captures: flush_timeout 1000 (isolated records, a cluster,
    records trickling in while the count runs), 5000 (a full burst before the
    time-out, then the rest), and 0."""
    bench = ProbeBench(dut, "probe-flush-timeout")
    rng = bench.rng
    for c in range(4):
        bench.fmt[c] = TxFormat(1_000_000, 8, PAR_NONE, 0)
    await bench.start()
    bench.stalls()          # a memory that never stalls: issue times are exact
    bit = bench.bit_ns(0)
    quiet = lambda cycles: ClockCycles(dut.clk_i, cycles)

    async def capture(timeout, phases, base):
        chans = [pattern_cfg(bench.fmt[0], TRIG)] + [channel_cfg(bench.fmt[c]) for c in (1, 2, 3)]
        glb = GlbCfg(ring_base=base, ring_size=8 * 200, pre_depth=2, flush_timeout=timeout)
        bench.clear_memory(base, glb.ring_size)
        await bench.apply(chans, glb)
        await quiet(10)
        await bench.set_arm(1)
        await bench.send(1, good_frames(rng, bench.fmt[1], 3, TRIG))
        await bench.send(0, [(TRIG, "ok")])
        await quiet(timeout + 800)
        for phase in phases:
            await phase()
            await quiet(timeout + 800)
        # One record, then a disarm before its count expires: FLUSH at once.
        await bench.send(2, good_frames(rng, bench.fmt[2], 1, TRIG))
        await quiet(100 if timeout > 200 else 0)
        await bench.disarm_and_drain()
        return glb

    async def isolated():
        await bench.send(1, good_frames(rng, bench.fmt[1], 1, TRIG))

    async def cluster():
        tasks = [cocotb.start_soon(bench.send(c, good_frames(rng, bench.fmt[c], 1, TRIG)))
                 for c in (1, 2, 3)]
        for task in tasks:
            await task

    async def trickle():
        # A frame every 12 bit times (600 cycles) against a 1000-cycle count.
        await bench.send(3, good_frames(rng, bench.fmt[3], 6, TRIG), gap_ns=2 * bit)

    async def dense():
        tasks = [cocotb.start_soon(send_at(bench, c, 1000 * c // 4,
                                           good_frames(rng, bench.fmt[c], 6, TRIG)))
                 for c in range(4)]
        for task in tasks:
            await task

    plans = [(1000, [isolated, isolated, cluster, trickle], 0x6000_0000),
             (5000, [dense], 0x6100_0000),
             (0, [isolated, cluster, trickle], 0x6200_0000)]
    results = []
    for timeout, phases, base in plans:
        glb = await capture(timeout, phases, base)
        flush_from = bench.arm_log[-1][0] + 1
        results.append((timeout, glb, flush_from))
        pred = bench.predict()
        session = pred.sessions[-1]
        records, dropped, _ = session.written(bench.responses(session.arm_cycle))
        assert dropped == 0
        bench.check_ring(glb, records, int(dut.wr_ptr_o.value), int(dut.wrap_o.value),
                         f"flush_timeout {timeout}")
        bench.check_axi()
        bench.check_trig(pred, session.arm_cycle)
        trig = [Record.unpack(r) for r in records if Record.unpack(r).trigger]
        assert [(r.channel, r.data) for r in trig] == [(0, TRIG)]

        kept = len(session.retained)
        pushes = [cycle for cycle, _ in session.post]

        def ring_at(n, kept=kept, pushes=pushes, trig_cycle=session.trigger_cycle):
            # The trigger takes effect at the end of its cycle; a push is in
            # the buffer from the cycle after it.
            if n <= trig_cycle:
                return 0
            return kept + sum(1 for p in pushes if p + 1 <= n)

        bursts = bench.check_burst_rules(glb, session.arm_cycle)
        assert sum(b[2] for b in bursts) == len(records)
        # Structural checks, burst by burst.
        claimed, prev_issue, off = 0, session.trigger_cycle, 0
        delays_short, delays_full = [], []
        for cycle, addr, beats, limit in bursts:
            waiting = ring_at(cycle) - claimed
            assert beats <= waiting, (
                f"cycle {cycle}: burst of {beats} with only {waiting} records in the buffer")
            waiting_from = next(n for n in range(prev_issue + 1, cycle + 1)
                                if ring_at(n) - claimed > 0)
            if cycle < flush_from and beats < limit and timeout == 0:
                # 0: at once, with whatever is waiting.
                delays_short.append(cycle - waiting_from)
            elif cycle < flush_from and beats < limit:
                # Records pushed close to the issue would make its length a
                # question of pipeline latency: the stimulus keeps them away.
                near = [p for p in pushes if abs(p + 1 - cycle) <= LATENCY_MAX + 2]
                assert not near, f"cycle {cycle}: pushes {near} too close to a short burst"
                assert beats == waiting, (
                    f"cycle {cycle}: short burst of {beats}, {waiting} records waiting")
                waited = cycle - waiting_from
                assert waited >= timeout, (
                    f"cycle {cycle}: short burst of {beats} after {waited} cycles with records"
                    f" waiting, flush_timeout {timeout}")
                delays_short.append(waited - timeout)
            elif cycle < flush_from:
                reached = next(n for n in range(prev_issue + 1, cycle + 1)
                               if ring_at(n) - claimed >= limit)
                delays_full.append(cycle - reached)
            claimed += beats
            prev_issue = cycle
        dut._log.info("flush_timeout %d: bursts %s; short-burst delay beyond the time-out %s,"
                      " full-burst delay %s", timeout, [(b[0], b[2]) for b in bursts],
                      delays_short, delays_full)
        assert delays_short, "no short burst before FLUSH"
        assert all(0 <= d <= LATENCY_MAX for d in delays_short + delays_full)
        if timeout == 0:
            continue
        assert len(set(delays_short)) == 1, f"time-out not constant: {delays_short}"
        # The whole issue sequence from the spec's rule, with those latencies.
        exp = simulate_writer(glb, session.trigger_cycle, flush_from, pred.end_cycle, ring_at,
                              timeout, delays_short[0],
                              min(delays_full) if delays_full else 0)
        got = [(cycle, addr - (glb.ring_base & ~7), beats) for cycle, addr, beats, _ in bursts]
        if [(o, b) for _, o, b in got] != [(o, b) for _, o, b in exp]:
            dut._log.error("bursts %s\nexpected %s", got, exp)
        assert [(o, b) for _, o, b in got] == [(o, b) for _, o, b in exp], "burst sequence"
        for (gc, go, gb), (ec, eo, eb) in zip(got, exp):
            if gc < flush_from:
                assert gb == burst_limit(glb, go) or gc == ec, (
                    f"short burst at {gc}, expected in cycle {ec}")
        flush_bursts = [b for b in bursts if b[0] >= flush_from]
        assert flush_bursts, "nothing left for FLUSH"
        first = flush_bursts[0][0]
        assert first - flush_from <= LATENCY_MAX + 1, (
            f"FLUSH burst in cycle {first}, FLUSH from cycle {flush_from}")
