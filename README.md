# odeon-trig

The digital part of a four-channel serial (UART) trigger and capture front end
for a bench logic analyzer, in SystemVerilog. It decodes every frame on raw
asynchronous lines, raises `trig_o` one clock after the stop-bit sample of a
frame that matches a byte pattern or shows a line error, and writes 64-bit
timestamped records to memory through an AXI4 write master. Target clock:
50 MHz on sky130hd. The specification is `doc/spec.rst`.

## Layout

| path | what |
|---|---|
| `rtl/` | one module per file; `odeon_trig.f` is the file list in compile order; `ot_pkg.sv` holds the types; `ot_assert.svh` the assertion macro; `lint.vlt` the Verilator waiver with its reason |
| `tests/run.py` | builds and runs every cocotb test on Verilator, in parallel, on fixed seeds |
| `tests/unit/` | unit tests, one file per unit, and thin harnesses |
| `tests/top/` | top-level testbench: harness, bench, tests |
| `tests/common/` | AXI4 write flattening and protocol checker shared by the harnesses |
| `tests/netlist/` | gate-level checks of the synthesized netlist (`make netlist`) |
| `tests/model/` | Python reference model of the receive path, trigger and capture path, written from the specification |
| `tests/cases/`, `tests/fixtures/` | test inputs written by the project / taken from elsewhere (none needed so far) |
| `flow/` | elaboration check (`elab.tcl`), OpenROAD flow settings (`config.mk`) and constraints (`constraint.sdc`) |
| `doc/spec.rst` | specification |

## Running

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3 with
cocotb 2.1, cocotbext-uart 0.1.4 and cocotbext-axi 0.1.28, sigrok-cli with its
protocol decoders. `.ci/run` installs the Python packages (pip) and
sigrok-cli (apt), then runs the test command:

    make lint test elab coverage formal mutants

* `make lint`: Verilator `--lint-only -Wall` on every unit as top, slang with
  `-Wextra -Werror` on the whole file list, Verible's format check on all
  SystemVerilog in `rtl/` and `tests/`.
* `make test`: all unit and top-level tests; `python3 tests/run.py FILTER`
  runs those whose name contains FILTER. Builds use random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`) and assertions on; each
  test has a fixed seed derived from its name. A test listed in
  `tests/known_failures.txt` is reported but does not fail the run (none is
  listed).
* `make elab`: Yosys reads the whole design and fails on any latch,
  combinational loop, undriven or multiply driven net.
* `make coverage`: the whole test suite again with Verilator
  `--coverage-line --coverage-user` (`tests/run.py --coverage`), every
  `coverage.dat` merged with `verilator_coverage` into an lcov file; prints
  line and branch figures per `rtl/` unit and in total and fails below 90%,
  on a missing report or an unparsed line. Verilator keys each point by
  module variant (one per parameter set) and instance, so the merged data is
  first summed per source point (`by_source.dat`) and a line or branch
  counts once, hit if any build hit it. Lines are then lcov's DA records;
  branches its BRDA records: Verilator writes both arms of every `if` and
  `?:` on the condition's line, and a BRDA record for each point of any line
  holding more than one; a case item alone on its line is a DA record only.
  Exclusions, each with its reason, are in `tests/cover/exclusions.txt`
  (a line or a source pattern, never a whole unit). Every test-plan cover point must be hit
  by the SV cover property or covergroup of its name in
  `tests/cover/<unit>_cover.sv` (bound into the unit), or, for a measured
  figure, by the passing test named in `tests/cover/measured.txt`.
* `make mutants`: the 30 deliberate faults of `tests/mutants/mutants.md`,
  each applied to its own copy of the repository and run against the test
  the table names; a survivor, a build error or a time-out fails the target.
  `make mutants-draw` draws the lines again from the table's seed on the RTL
  as it stands and rewrites the table.
* `make pnr` (not part of CI): the stock OpenROAD flow on sky130hd, slow and
  fast corners, in `build/pnr`.
* `make netlist` (not part of CI, after `make pnr` or `make synth`): the
  synthesized netlist in Icarus with the sky130 cell models, started from X:
  every control output must be known after reset, and one top-level smoke
  test must match the models.

The top-level benches drive the lines with cocotbext-uart's UartSource. That
version has no parity setting and no way to send a low stop bit, so the
benches send parity and stop bits as extra data bits of the source. The
memory is cocotbext-axi's AxiRam(Write) with random ready stalls; DECERR is
injected on its B channel by the bench, since AxiRam only produces SLVERR.
sigrok-cli's UART decoder reads a VCD of the line samples and its bytes must
match the records in memory.

## Parameters

| parameter | default | legal |
|---|---|---|
| `N_CH` | 4 | 1..8 (with a `cfg_t` of N_CH channels) |
| `OVERSAMPLE` | 16 | 8 or 16 |
| `ACC_W` | 24 | the width of `baud_inc` in `cfg_t` |
| `PRE_DEPTH` | 32 | 1..32, a power of two (buffer is 2 x PRE_DEPTH x 64 bits, at most 4,096) |
| `BURST_LEN` | 16 | 1..PRE_DEPTH |
| `MAX_OUTSTANDING` | 2 | 1..2 |

## Measured figures

| figure | requirement | measured | by |
|---|---|---|---|
| T1 trigger latency | at most 3 clocks after the first-stop-bit strobe, the same everywhere | 1 clock on all four channels for pattern (1 to 4 bytes, masked), parity, framing and break triggers | `make test` (`test_top_trig_latency`) |
| T2 rate tolerance | zero byte errors, 8N2 at 16x, sender off by ±2%, 2,000 random frames per channel and per offset | one channel at 115,200 baud nominal: 0 errors in 2,000 frames at -2.003% and at +2.004%; all four channels at once through memory, 1 Mbaud nominal: 0 errors in 2,000 frames on each channel at -2.057% and at +2.041% | `make test` (`test_channel_rx` variants `t2_minus2`, `t2_plus2`; `test_top_t2` variants `sender_minus2`, `sender_plus2`) |
| T3 glitches | pulses under two ticks never start a frame or change a bit | at 16x: no frame from 120 pulses on an idle line, no bit changed in 240 frames with such a pulse | `make test` (`test_channel_rx:os16`, `test_glitch_filter`) |
| clock | 50 MHz closed on sky130hd, slow and fast corners, delays on all ports | every net routed, 0 router DRC and 0 antenna violations; worst setup slack +7.66 ns (slow corner, 20 ns period), worst hold slack +0.12 ns (fast corner); 18,012 cells after synthesis, 344,345 um^2 at 50% utilization | `make pnr` (run once, outside CI, on this RTL) |
| netlist | the synthesized netlist passes one top-level test and leaves reset from X with every control output known | 1,300 output checks after reset, none X or Z; the smoke test's 24 records match the models | `make netlist` (after that `make pnr`) |
| tick drift | none | 36,863 ticks in 1,000,000 clocks at `baud_inc` 618,475, equal to floor(N x inc / 2^24) | `make test` (`test_tick_gen`) |

## Known issues

- T3 at OVERSAMPLE 8: a pulse shorter than two ticks that starts within the filter's three-tick delay after a bit edge can move that edge past the 8x sample point and change the bit (6 of 119 such frames in `test_channel_rx:os8`, logged, not asserted); the requirement's figure is a 16x figure, where it holds.
- Every configuration apply makes every channel re-adopt and so clears its pattern history, even an apply that changes only the global part.
- Records dropped just before a disarm show only in `ovf_o`: the record that would carry `lost` arrives during the flush and is not kept.
- With two stop bits, a frame whose first stop bit fired the trigger is not recorded if `arm_i` falls before its second stop bit.
- The writer issues a burst at most every third cycle (its address arithmetic is pipelined): no limit at BURST_LEN 16, one beat in three cycles at BURST_LEN 1.
- Not exercised by any test: the 40-bit timestamp wrap; `ACC_W` other than 24.
- The coverage, formal and mutation targets (`make coverage formal mutants`) are not built yet.
- `make pnr` and `make netlist` are not part of CI: their figures above are from one run on this RTL and are not re-measured per landing.
