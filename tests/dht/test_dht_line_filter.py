"""oh_line_filter alone against the model (doc/odeon_dht.rst 3.2): random
line runs around the filter length (L - 1, L, L + 1 samples and longer),
reset in operation; lone low pulses and back-to-back runs of exactly L
samples and their L - 1 / L + 1 neighbours, also against the spec's rule
for whole runs; at LEN 50, 20 and 1."""
BUILD = {
    "toplevel": "oh_line_filter",
    "sources": ["rtl/dht/oh_line_filter.sv"],
    "variants": [{"name": "len50"}, {"name": "len20", "parameters": {"LEN": 20}},
                 {"name": "len1", "parameters": {"LEN": 1}}],
}

import ast
import os

import cocotb

from dht_unit import UnitBench
from model.dht_model import LineFilter

LEN = int(ast.literal_eval(os.environ.get("OT_TEST_PARAMS", "{}")).get("LEN", 50))


def spec_output(runs, length):
    """The output per cycle from the rule of spec 3.2 for whole runs of the
    line, from reset (output 1): a run of the other level than the output
    passes if it lasts at least L samples, and then shows exactly L cycles
    after its first sample; a shorter one, or one of the output's level,
    leaves the output as it is."""
    changes, out, start = [], 1, 0
    for level, run in runs:
        if level != out and run >= length:
            out = level
            changes.append((start + length, level))
        start += run
    expected, out = [], 1
    for cycle in range(start):
        while changes and changes[0][0] == cycle:
            out = changes.pop(0)[1]
        expected.append(out)
    return expected


def exact_len_runs(length):
    """(level, samples) runs on an idle line: a lone low pulse of exactly L
    samples, a train of back-to-back runs of exactly L samples of both
    levels, and lone pulses and trains of L - 1 and L + 1 and of each
    ordered pair of the three, every pattern between idle stretches of 2L."""
    idle = (1, 2 * length)
    near = [run for run in (length - 1, length, length + 1) if run >= 1]
    runs = [idle, (0, length), idle]
    for low in near:
        for high in near:
            runs += [(0, low), (1, high)] * 4 + [(0, low), idle]
    for low in near:
        runs += [(0, low), idle]
    return runs


@cocotb.test()
async def test_filter_exact_len(dut):
    """Lone pulses and back-to-back runs of exactly L samples and of L - 1
    and L + 1: the output equals the model's and the rule of spec 3.2 for
    whole runs every cycle; the lone pulse of L samples is on the output,
    low, for exactly L cycles. Cover cp_filter_pulse_limit."""
    bench = UnitBench(dut, f"dht-filter-exact-{LEN}")
    await bench.start({"line_i": 1})
    model = LineFilter(LEN)
    runs = exact_len_runs(LEN)
    levels = [level for level, run in runs for _ in range(run)]
    spec = spec_output(runs, LEN)
    outputs = []
    for cycle, level in enumerate(levels):
        got = await bench.cycle_io({"line_i": level}, ["line_o"])
        want = model.out
        model.step(level)
        bench.compare(got, {"line_o": want})
        assert got["line_o"] == spec[cycle], \
            f"cycle {cycle}: line_o = {got['line_o']}, spec 3.2 gives {spec[cycle]}"
        outputs.append(got["line_o"])
    # the first pattern: idle 2L, the lone low pulse of L samples, idle 2L
    lone = outputs[:5 * LEN]
    assert lone == [1] * (3 * LEN) + [0] * LEN + [1] * LEN, \
        f"lone pulse of {LEN} samples: the output is low {lone.count(0)} cycles"
    if LEN > 1:
        bench.cover("cp_filter_pulse_limit")


@cocotb.test()
async def test_filter_random(dut):
    """Runs of 1 to 3 L samples, many of exactly L - 1 and L; the output
    from a flop equals the model's every cycle. Cover cp_filter_pulse_limit."""
    bench = UnitBench(dut, f"dht-filter-{LEN}")
    rng = bench.rng
    await bench.start({"line_i": 1})
    model = LineFilter(LEN)
    level, seen = 1, set()
    for part in range(2):
        for _ in range(400):
            run = rng.choice([LEN - 1, LEN, LEN + 1, rng.randint(1, 3 * LEN)])
            run = max(run, 1)
            level ^= 1
            for _ in range(run):
                got = await bench.cycle_io({"line_i": level}, ["line_o"])
                want = model.out
                model.step(level)
                bench.compare(got, {"line_o": want})
            seen.add(run - LEN)
        if part == 0:
            await bench.reset_now({"line_i": 1})
            model.reset()
            level = 1
    # At LEN 1 no run is LEN - 1 samples long.
    assert ({-1, 0} if LEN > 1 else {0}) <= seen
    bench.cover("cp_filter_pulse_limit")
