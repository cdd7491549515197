"""Probe outside the suite: OVERSAMPLE 8 receive with a start-bit glitch in
every frame, senders off the nominal rate and bit edges displaced at random.

The channel alone (tb_ot_channel, OVERSAMPLE 8, ACC_W 24) receives segments
of 20 back-to-back 8N1 frames, each segment from a fresh reset and
adoption, its first start edge at a random tick phase. A glitch is a high
pulse of 1 to floor(2P) clock samples of rx_i starting 1 to floor(3P) - 1
clocks after the first clock sample of the start bit that reads low (P: the
tick period in clocks). A segment fails if any frame in it is not as sent:
the records must be exactly the 20 bytes sent, in order, with no parity
error, framing error or break. Only the bytes sent decide; the model is not
run.

Conditions (CONDITIONS): at tick periods of 3.3 and 8 clocks, senders at
0, +0.5, +1, +1.25, +2, +3, -2 and -3 % with a glitch in every frame, and
the same offsets but 0 with no glitch, 500 segments each; at the nominal
rate, every bit edge displaced uniformly within 1/2, 3/4 and 1 tick either
way with a glitch in every start bit, 1,000 segments at 3.3 and 8 clocks
and 300 at 115,200 baud (P = 2^24 / 309,238 = 54.254 clocks). A sender off
by x has a bit time of 8P / (1 + x) clocks. Every segment has its own seed,
"channel-probe-os8-rate-<condition>-<segment>", so its stimulus depends on
neither the process that runs it nor the segments before it, and two trees'
results compare segment by segment (each segment's result carries a digest
of its stimulus). Sender edges keep 1 ns clear of the clock edges
(t3_off_clock); every start bit's glitch is checked on the line as driven,
sample by sample, before the segment is judged.

Run, from the top of the tree whose RTL is measured (about 37 CPU-minutes,
15 to 17 minutes' wall time on three processes, the build not counted)::

    OT_BUILD_DIR=<build folder> python3 tests/unit/probe_channel_os8_rate.py -j 3 \\
        --out <results.json>

``--only SUBSTRING`` keeps the conditions whose name holds it; ``--segments
N`` caps every condition at N segments (a trial, not the figures).
Side by side, with every segment whose result differs::

    python3 tests/unit/probe_channel_os8_rate.py --compare <a.json> <b.json>

The probe fails (exit status 1) if a simulation does not finish or does not
report every segment; failing segments are its measurement, not an error.
"""
import argparse
import bisect
import hashlib
import json
import math
import os
import pathlib
import random
import subprocess
import sys
import time
import zlib

UNIT_DIR = pathlib.Path(__file__).resolve().parent
ROOT = UNIT_DIR.parent.parent
TOPLEVEL = "tb_ot_channel"
PARAMETERS = {"OVERSAMPLE": 8, "ACC_W": 24}
# Set for the simulation and for the bench module imported below, whose
# tests then register in none of its variants.
VARIANT = "probe_os8_rate"
ACC_W = PARAMETERS["ACC_W"]
FRAMES = 20
# Idle ticks from the adoption to the first start edge, plus a random
# fraction of one tick: the random tick phase.
LEAD_TICKS = 16
# Line time after the last frame's stop bit before the records are read:
# a frame started late in the segment ends within it.
TAIL_BITS = 12


def increment(tick):
    """baud_inc at ACC_W 24 for a tick period in clocks or "115200"."""
    if tick == "115200":
        return round(115_200 * 8 * (1 << ACC_W) / 50_000_000)
    return round((1 << ACC_W) / float(tick))


def condition(tick, offset, glitch, jitter, segments):
    kind = f"jitter{jitter:g}" if jitter else ("glitch" if glitch else "clean")
    return {"name": f"P{tick}_{100 * offset:+.2f}%_{kind}", "tick": tick, "offset": offset,
            "glitch": glitch, "jitter": jitter, "segments": segments}


OFFSETS = (0.0, 0.005, 0.01, 0.0125, 0.02, 0.03, -0.02, -0.03)
CONDITIONS = ([condition(tick, offset, True, 0, 500) for tick in ("3.3", "8") for offset in OFFSETS]
              + [condition(tick, offset, False, 0, 500) for tick in ("3.3", "8")
                 for offset in OFFSETS if offset]
              + [condition(tick, 0.0, True, jitter, 300 if tick == "115200" else 1000)
                 for jitter in (0.5, 0.75, 1.0) for tick in ("3.3", "8", "115200")])

# Failing segments as the README states them for these conditions (on other
# seeds), for the table; None where it states none.
STATED = {"P3.3_+0.50%_glitch": 0, "P3.3_+1.00%_glitch": 0, "P3.3_+1.25%_glitch": 35,
          "P3.3_+2.00%_glitch": 496, "P3.3_+3.00%_glitch": 500,
          "P8_+0.50%_glitch": 0, "P8_+1.00%_glitch": 0, "P8_+1.25%_glitch": 0,
          "P8_+2.00%_glitch": 494, "P8_+3.00%_glitch": 500,
          "P3.3_-2.00%_glitch": 0, "P3.3_-3.00%_glitch": 0,
          "P8_-2.00%_glitch": 0, "P8_-3.00%_glitch": 0,
          "P3.3_+0.00%_jitter0.5": 0, "P8_+0.00%_jitter0.5": 0, "P115200_+0.00%_jitter0.5": 0,
          "P3.3_+0.00%_jitter0.75": 22, "P8_+0.00%_jitter0.75": 17,
          "P115200_+0.00%_jitter0.75": 3,
          "P3.3_+0.00%_jitter1": 99, "P8_+0.00%_jitter1": 76, "P115200_+0.00%_jitter1": 17}
STATED.update({c["name"]: 0 for c in CONDITIONS if not c["glitch"]})


# ------------------------------------------------------------- simulation
if os.environ.get("OT_PROBE_WORK"):
    import cocotb
    from cocotb.triggers import Timer

    from test_channel_rx import PERIOD_PS, ChannelBench, cfg_for, t3_drive, t3_off_clock

    def check_start_bits(bench, times, pulses):
        """The line as driven, sampled by the clock: each start bit's first
        low sample where its edge puts it, and its glitch exactly the high
        samples asked for, low samples around it."""
        cycles = [bench.cycle_of(t) for t, _ in bench.line.events]
        levels = [level for _, level in bench.line.events]

        def sample(cycle):
            index = bisect.bisect_right(cycles, cycle)
            return levels[index - 1] if index else 1

        for frame, (first, width) in enumerate(pulses):
            first_low = bench.cycle_of(times[10 * frame])
            start = first - 1 - first_low
            got = [sample(first_low + k) for k in range(-1, start + width + 1)]
            assert got == [1] + [0] * start + [1] * width + [0], (frame, first_low, got)

    async def run_segment(bench, cond, segment):
        """One segment: reset, adoption, 20 frames, the records read back."""
        seed = f"channel-probe-os8-rate-{cond['name']}-{segment}"
        rng = random.Random(seed)
        inc = increment(cond["tick"])
        period = (1 << ACC_W) / inc
        bit_ps = 8 * period * PERIOD_PS / (1 + cond["offset"])
        # The frame-ready delays depend on the segment alone.
        bench.rng = random.Random(seed + "-ready")
        bench.line.events.clear()
        await bench.release()
        await bench.apply(cfg_for(baud_inc=inc))
        adopt = bench.adopts[-1]
        first_ps = (bench.edge0_ps + (adopt + 1) * PERIOD_PS
                    + (LEAD_TICKS + rng.random()) * period * PERIOD_PS)
        sent = [rng.getrandbits(8) for _ in range(FRAMES)]
        levels = [level for data in sent
                  for level in [0] + [(data >> k) & 1 for k in range(8)] + [1]]
        spread = cond["jitter"] * period * PERIOD_PS
        times = [t3_off_clock(bench, first_ps + index * bit_ps
                              + (rng.uniform(-spread, spread) if spread else 0))
                 for index in range(len(levels))]
        pulses = []
        if cond["glitch"]:
            for frame in range(FRAMES):
                first_low = bench.cycle_of(times[10 * frame])
                start = rng.randint(1, math.floor(3 * period) - 1)
                width = rng.randint(1, math.floor(2 * period))
                # Inside the start bit: its last sample still reads the start's 0.
                assert first_low + start + width <= bench.cycle_of(times[10 * frame + 1]), \
                    (cond["name"], segment, frame)
                # t3_drive takes the first cycle of the synchronized line,
                # one after the first rx_i sample.
                pulses.append((first_low + start + 1, width))
        stimulus = repr((adopt, sent, times, pulses)).encode()
        await t3_drive(bench, list(zip(times, levels)), pulses)
        await Timer(round(TAIL_BITS * bit_ps), unit="ps")
        check_start_bits(bench, times, pulses)
        got = [(frame.data, frame.parity_err, frame.framing_err, frame.brk)
               for _, frame in bench.frames]
        ok = got == [(data, 0, 0, 0) for data in sent]
        result = {"cond": cond["name"], "seg": segment, "ok": ok,
                  "digest": hashlib.sha256(stimulus).hexdigest()[:16]}
        if not ok:
            result.update(sent=sent, got=got)
        return result

    @cocotb.test()
    async def probe_segments(dut):
        """This process's share of every condition's segments."""
        work = json.loads(os.environ["OT_PROBE_WORK"])
        shard, shards = work["shard"], work["shards"]
        bench = ChannelBench(dut)
        await bench.start()
        with open(work["out"], "w") as out:
            for cond in work["conditions"]:
                for segment in range(shard, cond["segments"], shards):
                    out.write(json.dumps(await run_segment(bench, cond, segment)) + "\n")
                    out.flush()


# ----------------------------------------------------------------- runner
def build(build_dir):
    """The channel bench's build at OVERSAMPLE 8, ACC_W 24, with the suite's
    sources, include folders and Verilator arguments."""
    sys.path.insert(0, str(ROOT / "tests"))
    import run
    from cocotb_tools.runner import get_runner
    run.use_ccache()
    sources = run.expand_sources(run.read_build(UNIT_DIR / "test_channel_rx.py")["sources"])
    get_runner("verilator").build(
        sources=sources, hdl_toplevel=TOPLEVEL, parameters=PARAMETERS,
        includes=[str(inc) for inc in run.INCLUDES], build_args=run.VERILATOR_ARGS,
        build_dir=build_dir, always=True, log_file=build_dir / "build.log")


def simulate(build_dir, work_file):
    """Runs inside a child process: one share of the segments."""
    from cocotb_tools.runner import get_runner
    work = json.loads(pathlib.Path(work_file).read_text())
    seed = zlib.crc32(VARIANT.encode()) & 0x7FFFFFFF
    # The runner hands the simulation this process's sys.path as PYTHONPATH.
    sys.path[:0] = [str(ROOT / "tests"), str(UNIT_DIR)]
    pythonpath = os.pathsep.join(sys.path)
    get_runner("verilator").test(
        test_module=pathlib.Path(__file__).stem, hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog", test_dir=UNIT_DIR, build_dir=build_dir, seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": pythonpath, "OT_TEST_VARIANT": VARIANT,
                   "OT_TEST_PARAMS": repr(PARAMETERS), "OT_PROBE_WORK": json.dumps(work)},
        results_xml=str(pathlib.Path(work["out"]).with_suffix(".xml")),
        log_file=pathlib.Path(work["out"]).with_suffix(".log"))


def measure(args):
    build_root = pathlib.Path(os.environ.get("OT_BUILD_DIR", ROOT / "build")) / "probe_os8_rate"
    build_dir = build_root / "sim_build"
    build_root.mkdir(parents=True, exist_ok=True)
    conditions = [dict(c) for c in CONDITIONS if not args.only
                  or any(part in c["name"] for part in args.only)]
    if not conditions:
        raise SystemExit("no condition matched")
    if args.segments:
        for c in conditions:
            c["segments"] = min(c["segments"], args.segments)
    began = time.time()
    build(build_dir)
    built = time.time()
    procs = []
    for shard in range(args.j):
        out = build_root / f"shard{shard}.jsonl"
        out.unlink(missing_ok=True)
        work_file = build_root / f"shard{shard}.work.json"
        work_file.write_text(json.dumps({"shard": shard, "shards": args.j, "out": str(out),
                                         "conditions": conditions}))
        procs.append((out, subprocess.Popen(
            [sys.executable, __file__, "--simulate", str(build_dir), str(work_file)],
            stdout=open(build_root / f"shard{shard}.run.log", "w"), stderr=subprocess.STDOUT)))
    status = [proc.wait() for _, proc in procs]
    cpu = os.times()
    segments = [json.loads(line) for out, _ in procs if out.exists()
                for line in out.read_text().splitlines()]
    want = {(c["name"], s) for c in conditions for s in range(c["segments"])}
    have = {(r["cond"], r["seg"]) for r in segments}
    rtl = ROOT / "rtl" / "uart" / "ot_uart_rx.sv"
    report = {"tree": str(ROOT), "ot_uart_rx_sha256": hashlib.sha256(rtl.read_bytes()).hexdigest(),
              "conditions": conditions, "segments": sorted(segments, key=lambda r: (r["cond"], r["seg"])),
              "build_s": round(built - began, 1), "wall_s": round(time.time() - built, 1),
              "cpu_s": round(cpu.children_user + cpu.children_system, 1)}
    pathlib.Path(args.out).write_text(json.dumps(report, indent=0))
    print_table([report])
    print(f"build {report['build_s']} s; simulation {report['wall_s']} s wall on {args.j} "
          f"processes, {report['cpu_s']} CPU-s in all (build included)")
    passed = [out.with_suffix(".xml").exists() and 'failures="0"' in out.with_suffix(".xml")
              .read_text() and 'errors="0"' in out.with_suffix(".xml").read_text()
              for out, _ in procs]
    if any(status) or not all(passed) or want != have:
        print(f"FAILED: exit status {status}, cocotb passed {passed}; {len(want - have)} "
              f"segments not reported (see {build_root}/shard*.log)")
        return 1
    return 0


def counts(report):
    out = {}
    for r in report["segments"]:
        total, failed = out.get(r["cond"], (0, 0))
        out[r["cond"]] = (total + 1, failed + (not r["ok"]))
    return out


def print_table(reports, labels=None):
    labels = labels or [f"failing ({i})" for i in range(len(reports))]
    names = [c["name"] for c in reports[0]["conditions"]]
    tallies = [counts(r) for r in reports]
    head = f"{'condition':28} {'segments':>8} " + " ".join(f"{l:>16}" for l in labels) \
        + f" {'stated':>7}"
    print(head)
    print("-" * len(head))
    for name in names:
        total = tallies[0].get(name, (0, 0))[0]
        stated = STATED.get(name)
        print(f"{name:28} {total:8d} "
              + " ".join(f"{t.get(name, (0, 0))[1]:16d}" for t in tallies)
              + f" {'-' if stated is None else stated:>7}")


def compare(path_a, path_b):
    a, b = (json.loads(pathlib.Path(p).read_text()) for p in (path_a, path_b))
    print(f"a: {a['tree']} (ot_uart_rx.sv {a['ot_uart_rx_sha256'][:12]})")
    print(f"b: {b['tree']} (ot_uart_rx.sv {b['ot_uart_rx_sha256'][:12]})")
    print_table([a, b], ["failing (a)", "failing (b)"])
    by_b = {(r["cond"], r["seg"]): r for r in b["segments"]}
    same_stimulus = True
    differ = []
    for r in a["segments"]:
        other = by_b.get((r["cond"], r["seg"]))
        if other is None:
            continue
        same_stimulus &= other["digest"] == r["digest"]
        if other["digest"] != r["digest"]:
            print(f"stimulus differs: {r['cond']} segment {r['seg']}")
        if other["ok"] != r["ok"]:
            differ.append((r, other))
    print(f"{len(differ)} segments differ between a and b; stimulus "
          f"{'identical in every segment' if same_stimulus else 'NOT identical'}")
    for r, other in differ:
        bad = r if not r["ok"] else other
        print(f"  {r['cond']} segment {r['seg']}: a {'ok' if r['ok'] else 'FAIL'}, "
              f"b {'ok' if other['ok'] else 'FAIL'}; sent {[hex(d) for d in bad['sent']]}, "
              f"failing side received {[(hex(g[0]),) + tuple(g[1:]) for g in bad['got']]}")
    return 0 if same_stimulus else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("-j", type=int, default=3, help="simulation processes (at most 3)")
    parser.add_argument("--out", default="probe_os8_rate.json")
    parser.add_argument("--only", nargs="*", help="conditions whose name holds one of these")
    parser.add_argument("--segments", type=int, help="at most this many segments per condition")
    parser.add_argument("--compare", nargs=2, metavar=("A", "B"))
    parser.add_argument("--simulate", nargs=2, help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.simulate:
        simulate(*(pathlib.Path(p) for p in args.simulate))
        return 0
    if args.compare:
        return compare(*args.compare)
    if not 1 <= args.j <= 3:
        raise SystemExit("-j: 1 to 3 processes")
    return measure(args)


if __name__ == "__main__":
    sys.exit(main())
