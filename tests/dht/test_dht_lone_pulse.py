"""Pulses of about the filter length on idle lines of odeon_dht at its
defaults (doc/odeon_dht.rst 3.2, 4.3, 9): a lone low pulse of exactly L
samples, a train of back-to-back runs of exactly L samples of both levels,
and lone pulses of L - 1 and L + 1 samples, one per channel at once; memory
and trig_o against the model, each record's flags against spec 9."""
BUILD = {
    "toplevel": "tb_odeon_dht",
    "sources": ["rtl/dht/odeon_dht.f", "tests/dht/tb_odeon_dht.sv"],
    "timeout_s": 600,
}

import cocotb

from dht_bench import (CLK_PER_US, DhtBench, N_CH, PERIOD_PS, arm_capture, check_capture,
                       first_item_is_trigger)
from model import dht_model as M

# One sample is one clock period; the bench's line changes fall half a ns
# past whole ns and its clock edges on whole ns, so a low of k periods is
# seen on exactly k samples.
SAMPLE_NS = PERIOD_PS // 1000
L = CLK_PER_US
IDLE_NS = 400_000
NO_RESP = dict(no_resp=1, count=0, win_err=1, err_phase=M.P_START)
# (runs of (level, samples) after the idle line, the record spec 9 gives or
# None): a lone low pulse of at least 1 us is a reading whose host start is
# out of its window, ending as no response (4.3); the train ends as a cut
# reading after one bit (the fall that ends a bit's high counts it, 4.3),
# its host start out of its window first; a pulse of L - 1 samples never
# passes the filter (3.2).
CASES = {
    0: ([(0, L)], dict(NO_RESP, hit=1)),
    1: ([(0, L), (1, L)] * 3 + [(0, L)],
        dict(cut=1, count=1, win_err=1, err_phase=M.P_START)),
    2: ([(0, L - 1)], None),
    3: ([(0, L + 1)], dict(NO_RESP)),
}


@cocotb.test()
async def test_lone_pulse(dut):
    """One record for each pulse of at least L samples, none for L - 1, no
    assertion on the way. Cover cp_lone_pulse."""
    assert N_CH >= len(CASES) and L == M.CLK_PER_US_DEFAULT, "the cases use the defaults"
    bench = DhtBench(dut, "dht-lone-pulse")
    await bench.start()
    await arm_capture(bench, [M.ChCfg(enable=1) for _ in range(N_CH)])
    lines = bench.lines()
    for ch, (runs, _) in CASES.items():
        for level, samples in runs:
            lines[ch].hold(level, samples * SAMPLE_NS)
        lines[ch].idle(IDLE_NS)
    await bench.play(lines[:len(CASES)])
    _, _, pairs = await check_capture(bench)
    pairs = first_item_is_trigger(pairs)
    for ch, (_, want) in CASES.items():
        got = [(head, data) for head, data in pairs if head.channel == ch]
        assert len(got) == (want is not None), \
            f"channel {ch}: {len(got)} records in memory, {int(want is not None)} expected"
        if want is None:
            continue
        fields = {"cks_err": 0, "no_resp": 0, "win_err": 0, "cut": 0, "tmo": 0,
                  "err_phase": 0, "err_bit": 0, "count": 40, "hit": 0}
        fields.update(want)
        head, data = got[0]
        seen = {name: getattr(data if name in ("err_phase", "err_bit") else head, name)
                for name in fields}
        assert seen == fields, f"channel {ch}: {seen}, spec 9 gives {fields}"
    expected = sum(want is not None for _, want in CASES.values())
    assert len(pairs) == expected, f"{len(pairs)} readings in memory, {expected} expected"
    bench.cover("cp_lone_pulse")
