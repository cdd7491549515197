# odeon-trig

Release 1.0 of `odeon_trig`. The digital part of a four-channel serial (UART) trigger and capture front end
for a bench logic analyzer, in SystemVerilog. It decodes every frame on raw
asynchronous lines, raises `trig_o` one clock (two at OVERSAMPLE 8) after
the stop-bit sample of a frame that matches a byte pattern or shows a line
error (on the n-th such event if asked), and writes 64-bit timestamped records to memory through an
AXI4 write master: pre-trigger records, the trigger record, whose address it
reports, and a post-trigger count after which the capture stops by itself.
Target clock: 50 MHz on sky130hd. The specification is `doc/spec.rst`.

The project grows by companion blocks for the same analyzer, each usable
alone with its own top, file list, spec, tests and flow settings, on the
units in `rtl/common/` that every block shares (synchronizer and RAM
wrappers, and `ot_capture_path`: capture buffer, controller and AXI4 writer
wired together). A block hands the capture path 64-bit records; an event
that does not fit one record beside its full timestamp is an *item* of up to
four consecutive records, which the capture path stores, drops and writes
whole (`doc/spec.rst` 7.5).

| block | top, spec | what it does | state |
|---|---|---|---|
| odeon-trig | `odeon_trig`, `doc/spec.rst` | four UART channels (above) | release 1.0 |
| odeon-spi | `odeon_spi`, `doc/odeon_spi.rst` | one SPI bus: modes 0 to 3, words of 4 to 16 bits, masked word sequences on MOSI and MISO, the n-th word of a transfer, partial words; a word of both lines is one item of two records | release 1.0 |
| odeon-i2c | `odeon_i2c`, `doc/odeon_i2c.rst` | a passive I2C monitor: START, repeated START and STOP qualified against the data change at the SCL fall, 7- and 10-bit addresses, general call, START byte, data with ACK/NACK, clock stretching, bus timeout, misplaced conditions; one record per event | in RTL with its spec, model, unit and top-level tests and one synthesis; no coverage, formal, mutants or layout yet |
| odeon-dht | `odeon_dht`, `doc/odeon_dht.rst` | N_CH single-wire lines of DHT22/AM2302 and DHT11 humidity sensors: host start, response, 40 bits by pulse width, checksum, signed humidity and temperature, threshold and check triggers; a reading is one item of two records | as odeon-i2c |
| odeon-a429 | `odeon_a429`, `doc/odeon_a429.rst` | N_CH ARINC 429 receivers at 100 and 12.0 to 14.5 kb/s from hi/lo line-receiver outputs: self-clocking RZ decoding, gap check from the measured bit time, label and SDI filters, pattern and error triggers; a word is one item of two records | as odeon-i2c |

## Layout

| path | what |
|---|---|
| `rtl/common/` | the shared, protocol-neutral units: synchronizer and RAM wrappers, capture buffer, capture controller, AXI4 writer; `ot_pkg.sv` their types (global configuration, the record's common fields, AXI structs); `ot_assert.svh` the assertion macro |
| `rtl/uart/` | odeon_trig's own units, its package `ot_uart_pkg.sv` and its file list `odeon_trig.f` (compile order, shared units first) |
| `rtl/spi/`, `rtl/i2c/`, `rtl/dht/`, `rtl/a429/` | each companion block's own units (prefixes `os_`, `oi_`, `oh_`, `oa_`), its package and its file list (`odeon_<block>.f`, shared units first) |
| `rtl/lint.vlt` | the Verilator waiver, with its reason |
| `tests/run.py` | builds and runs every cocotb test on Verilator, in parallel, on fixed seeds |
| `tests/unit/` | unit tests, one file per unit, and thin harnesses |
| `tests/top/` | top-level testbench: harness, bench, tests |
| `tests/common/` | AXI4 write flattening and protocol checker shared by the harnesses; AXI ready stalls shared by the benches |
| `tests/netlist/` | gate-level checks of the synthesized netlist (`make netlist`) |
| `tests/spi/`, `tests/i2c/`, `tests/dht/`, `tests/a429/` | each companion block's unit tests (one per unit, with thin harnesses), top-level harness, bench, line drivers and tests |
| `tests/model/` | Python reference models of the receive path, trigger, capture path and each companion block's front end, written from the specifications |
| `tests/cover/` | coverage run and report (`make coverage`): cover-point bind modules, exclusions, measured-figure points |
| `tests/mutants/` | the deliberate-fault table and its runner (`make mutants`) |
| `formal/` | SymbiYosys wrappers and tasks of odeon_trig's, the shared and odeon-spi's units (`make formal`) |
| `tests/cases/`, `tests/fixtures/` | test inputs written by the project / taken from elsewhere (none needed so far) |
| `flow/` | elaboration check (`elab.tcl`); each block's OpenROAD flow settings (`config.mk`) and constraints (`constraint.sdc`) in `flow/<block>/` (`uart`, `spi`, `i2c`, `dht`, `a429`) |
| `doc/` | specifications: `spec.rst` (odeon_trig and the shared capture path), `odeon_spi.rst`, `odeon_i2c.rst`, `odeon_dht.rst`, `odeon_a429.rst` |

## Running

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys with
yices and bitwuzla, eqy, Python 3 with cocotb 2.1, cocotbext-uart 0.1.4,
cocotbext-axi 0.1.28, cocotbext-spi 0.5.0 and cocotbext-i2c 0.1.2, sigrok-cli
with its protocol decoders, ccache. `.ci/run` installs the Python packages
(pip), sigrok-cli and ccache (apt), checks that the other tools are on PATH,
then runs the test command:

    make lint test elab coverage formal mutants

Measured in a fresh clone with an empty HOME on this project's 8-core
machine, with nothing else running: `.ci/run` passed in 16 min 38 s of
wall time and 114 minutes of CPU time (6,466 s user + 355 s system, by
`/usr/bin/time`), most of it `make test` (700 cases passed, no known
failure listed); `make coverage` took seconds (it merged the data `make
test` wrote). On two cores (another fresh clone, of a commit that differs
from this one only in this file, on this machine, `taskset -c 0,1`, so
`nproc` gives 2; a layout ran on the other six cores during its first 30
minutes) `.ci/run` passed in 1 h 05 min 18 s of wall time (7,276 s user +
376 s system), inside CI's two-hour limit by 55 minutes (known issues). Of `tests/dht` only the line filter's unit test
(`test_dht_line_filter`) and a short top-level test of pulses of about the
filter's length (`test_dht_lone_pulse`) are in the suite, and of
`tests/a429` the word receiver's two unit tests (`test_a429_word_rx`,
`test_a429_word_rx_gap`) and two short top-level tests
(`test_a429_gap_ref`, `test_a429_held`); their other tests are not
(known issues).

* `make lint`: Verilator `--lint-only -Wall` on every unit as top, slang with
  `-Wextra -Werror` on each block's file list, Verible's format check on all
  SystemVerilog in `rtl/`, `tests/` and `formal/`.
* `make test`: all unit and top-level tests of the blocks in `tests/unit`,
  `tests/top`, `tests/spi` and `tests/i2c`, `test_dht_line_filter` and
  `test_dht_lone_pulse` of `tests/dht`, and `test_a429_word_rx`,
  `test_a429_word_rx_gap`, `test_a429_gap_ref` and `test_a429_held` of
  `tests/a429` (not yet the other tests of those two folders: known issues;
  `tests/run.py` lists the single files of those folders that are in the
  suite), built with
  Verilator `--coverage-line --coverage-user` and the cover-point bind
  modules, so that `make coverage` can use their data; `python3
  tests/run.py FILTER` runs those whose name contains FILTER (with coverage
  only if `--coverage` is given), as many at once as `nproc` gives (`-j N`
  or `make test JOBS=N` sets it). Jobs whose builds are the same (toplevel,
  sources, parameters, defines, build arguments, coverage on or off) share
  one Verilator build in `build/test/shared/<digest>`; the digest covers the
  content of the sources and headers too, so an edit rebuilds. One job
  builds while the others that need it wait, and a build that fails fails
  each of them. Each job keeps its own folder (`build/test/<test>.<variant>`)
  with a copy of the build's `build.log`, its `sim.log`, `results.xml` and
  `coverage.dat`; a run of all tests removes the shared builds none used.
  Verilator's C++ is compiled through ccache, its cache in `build/ccache`
  (so a run needs no HOME); without ccache a CI run (`CI` set) fails, a
  local run says so on one line and compiles uncached. Builds use random initial state
  (`--x-initial unique`, `+verilator+rand+reset+2`) and assertions on; each
  test has a fixed seed derived from its name. A test listed in
  `tests/known_failures.txt` is reported but does not fail the run (none
  is listed now). Every run of `tests/run.py` writes `manifest.json` beside the
  builds (`build/test`, or `$OT_BUILD_DIR/test`): coverage on or off, the
  filters, each job with its result and its `coverage.dat` digest, the
  digest of every file of `rtl/` and `tests/` at the start, and any file
  that changed during the run.
* `make elab`: Yosys reads each block's whole design and fails on any latch,
  combinational loop, undriven or multiply driven net.
* `make formal`: every task of `formal/*.sby` (SymbiYosys, PDR or
  k-induction, unbounded); one line per property; fails on a failed,
  undecided, timed-out or errored task. The properties, the wrappers'
  assumptions and the parameters proved are in the spec, section 10.1.
* `make coverage`: checks each block on its own: `odeon_trig` (the units
  of `rtl/uart/odeon_trig.f`, shared ones included, against the test plan
  of `doc/spec.rst`), then `odeon_spi` (the units of `rtl/spi/odeon_spi.f`,
  shared ones included, against the test plan of `doc/odeon_spi.rst`). A
  block's data are the `coverage.dat` files of its tests: for `odeon_trig`
  every test whose build holds a unit of its file list (the SPI tests of the
  shared units too, as before), for `odeon_spi` every test whose build holds
  one of its own units, so a shared unit's figure under `odeon_spi` comes
  from the builds that hold `odeon_spi`. It takes the data of the last
  `make test` if its manifest shows it is this tree's and complete (every
  test of the blocks checked ran all its cases with coverage and passed,
  each `coverage.dat` is that run's, no file of `rtl/` or `tests/` changed
  during the run or since); otherwise it prints why on one line and runs
  those tests again with `tests/run.py --coverage`. `--block uart` or
  `--block spi` checks one block only (with `--report-only`, the data of a
  run of that block's tests alone, without a new run). Per block, every
  `coverage.dat` is merged with `verilator_coverage` into an lcov file
  (`build/cover/<block>/`); it prints line and branch figures per unit and
  in total and fails when a block is below 90% of lines or of branches, on
  a missing report or an unparsed line. Verilator keys each point by
  module variant (one per parameter set) and instance, so the merged data is
  first summed per source point (`by_source.dat`) and a line or branch
  counts once, hit if any build hit it. Lines are then lcov's DA records;
  branches its BRDA records: Verilator writes both arms of every `if` and
  `?:` on the condition's line, and a BRDA record for each point of any line
  holding more than one; a case item alone on its line is a DA record only.
  Exclusions, each with its reason, are in `tests/cover/exclusions.txt`
  (a line or a source pattern, never a whole unit; one in a shared unit
  applies to both blocks). Every point of a block's test plan must be hit
  by the SV cover property or covergroup of its name in the cover module
  `tests/cover/<unit>_cover.sv` of one of the block's units (bound into the
  unit; for `odeon_spi` its own units, `os_*` and `odeon_spi`, since the
  shared units' cover modules hold `odeon_trig`'s points), or, for a
  measured figure or end-to-end check, by the passing tests named in
  `tests/cover/measured.txt` (`odeon_trig`) or
  `tests/cover/measured_spi.txt` (`odeon_spi`).
* `make mutants`: every block's table of 30 deliberate faults,
  `tests/mutants/mutants.md` (odeon_trig: `rtl/common`, `rtl/uart`) and
  `tests/mutants/mutants_spi.md` (odeon-spi: `rtl/spi`, seed
  `odeon-spi-mutants-1`), each fault applied to its own copy of the
  repository and run against the test the table names; a missing table, a
  survivor, a build error or a time-out fails the target. Each test of the
  tables must pass without the fault: the last `make test` result counts
  when its manifest shows this very tree and all the test's cases passed,
  else the test runs on an unchanged copy. The copies compile through the
  ccache of `build/ccache`. `make mutants-draw BLOCK=uart` (the default) or
  `BLOCK=spi` draws that block's lines again from its table's seed on the
  RTL as it stands and rewrites its table.
* `make pnr` (not part of CI): the stock OpenROAD flow on sky130hd, slow and
  fast corners, in `build/pnr`, for the block `BLOCK` names: `uart`
  (odeon_trig, the default), `spi`, `i2c`, `dht` or `a429`, then the
  flow's own metadata check (`metadata-generate`, `metadata-check`) against
  the block's `flow/<block>/rules-base.json`: it fails unless the final
  results show no detailed-route DRC violation and a worst setup and hold
  slack of at least 0 over the slow and fast corners; a missing figure or
  rules file fails it too, and the flow itself stops on an unrouted net.
  For `spi` it then reports the four line paths, pin to first synchronizer
  flop, at both corners (`flow/spi/line_paths.tcl`, into
  `build/pnr/reports/sky130hd/odeon_spi/base/line_paths.rpt`).
  `make synth` stops after synthesis.
* `make netlist` (not part of CI, after `make pnr` or `make synth` of the
  same `BLOCK`, `uart` or `spi`): the synthesized netlist in Icarus with the
  sky130 cell models, started from X: every control output must be known
  after reset, and one top-level smoke test must match the models
  (`tests/netlist/`).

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
| `ACC_W` | 24 | 16..32 (a channel uses the low ACC_W bits of the 32-bit `baud_inc`) |
| `PRE_DEPTH` | 32 | 1..32, a power of two (buffer is 2 x max(PRE_DEPTH, N_CH rounded up to a power of two) x 64 bits, at most 4,096; spec 7.1) |
| `BURST_LEN` | 16 | 1..PRE_DEPTH |
| `MAX_OUTSTANDING` | 2 | 1..2 |
| `AW_ID`, `AW_CACHE`, `AW_PROT` | 0, 4'b0011, 3'b000 | any (AWCACHE default: normal non-cacheable bufferable) |

Outputs besides the AXI4 master: `trig_o`, `wr_ptr_o`, sticky `ovf_o`,
`bus_err_o`, `wrap_o` and `done_o` (the capture stopped on its
`post_count`), `busy_o`, and `trig_addr_o` with `trig_addr_valid_o` (the
trigger record's byte address in memory, once its burst is acknowledged).
The integrator's obligations are in the spec, section 1.4.

## Measured figures

| figure | requirement | measured | by |
|---|---|---|---|
| T1 trigger latency | at most 3 clocks after the first-stop-bit strobe, the same everywhere | from the first stop sample tick: 1 clock at OVERSAMPLE 16 and 2 at OVERSAMPLE 8 (its stop decision comes one clock after the tick), on all four channels for pattern (1 to 4 bytes, masked), parity, framing and break triggers and a pattern frame with a low second stop bit, at both OVERSAMPLE values; for `trig_count` 0, 1, 2 and 300 at 16x and 2 at 8x; for a sequence straddling two configuration applies at 16x | `make test` (`test_top_trig_latency` variants `default`, `os8`; `test_top_trig_count` variants `default`, `os8`; `test_top_cfg_unchanged`) |
| T2 rate tolerance | zero byte errors, 8N2 at 16x, sender off by ±2%, 2,000 random frames per channel and per offset | one channel at 115,200 baud nominal: 0 errors in 2,000 frames at -2.003% and at +2.004%; all four channels at once through memory, 1 Mbaud nominal: 0 errors in 2,000 frames on each channel at -2.057% and at +2.041% | `make test` (`test_channel_rx` variants `t2_minus2`, `t2_plus2`; `test_top_t2` variants `sender_minus2`, `sender_plus2`) |
| T2 at 8x (a figure, the target is 16x) | - | 8N2, 115,200 baud: 0 errors in 2,000 frames at -5.255% and at +3.500% | `make test` (`test_channel_rx` variants `t2_os8_minus`, `t2_os8_plus`) |
| T3 glitches | pulses under two ticks never start a frame or change a bit | filter alone: 15,382 single pulses of every length from 1 to ceil(2P) clock samples at every tick phase, both polarities, at tick periods P of 27.127, 54.254, 3.3 and 8 clocks: none flipped it; at 16x, 115,200 baud: pulses of 1 to 55 clock samples (2P = 54.25) at every tick phase, 17,640 in every bit of 1,764 frames and 1,764 on the idle line, and at a tick period of 3.3 clocks 5,920 in 592 frames and 592 on the idle line: no bit changed, no frame started; at 8x, 115,200 baud: pulses of 1 to 109 clock samples (2P = 108.5) at every tick phase, 25,740 in the start, data and stop bits of 8,580 frames and 6,435 on the idle line, and at 3.3 clocks 2,368 in 790 frames and 592 on the idle line: no bit changed, no frame started; on the stop samples, pulses of every length up to ceil(2P) from the clock of the tick two before a first or second stop sample tick, to that tick's clock or the clock after it, and exactly on its three tick samples, both levels, in 8N1 and 8N2 frames: at 16x, 115,200 baud, 1,014 pulses in 676 frames (32 of them exactly on three tick samples), at 8x, 115,200 baud, 1,986 in 1,324 frames (29), and at 8x and 3.3 clocks 3,000 in 2,000 frames (398): every record as sent, no framing error or break, none lost or added; at the top level, a pulse of 55 or 109 samples on three ticks on an idle line before a frame and before data bit 3's sample, at 16x and 8x: gap flag and data as sent; and a pulse on the three tick samples ending at the first stop sample tick (8x: 109 samples at P = 54.254, 7 at P = 3.3) or on the three ticks before it (16x: 55 samples) in 0x5A and 0x00, each followed at once by 0xA5: every record as sent, with its trigger bit; a frame right behind a low pulse on the last stop bit (every length and placement of the stop-sample sweep, 8N1 and 8N2), with one pulse of its own from the clock of a bit's second tick sample, ending on its last, or in its stop bit, both levels, also on exactly three tick samples: at 16x, 115,200 baud, 338 pairs, and at 3.3 clocks 500; at 8x, 115,200 baud, 662 pairs, and at 3.3 clocks 1,000: every record as sent, every frame behind placed for its own start edge (17 of the 1,000 at 3.3 clocks one tick before it, as spec 4.3 gives); at the top level at 8x, 54.254 and 3.3 clocks, 0xA5 right behind 0x5A's stop-sample pulse with a pulse of its own in data bit 0, data bit 3 or its stop bit, behind 0x5A's second stop bit at 8N2, and with the cycles of a reported capture (0x5A from 5,701, its pulse 9,871 to 9,979, 0xA5 from 10,042 with a pulse at 10,530 to 10,638): 0x11, 0x5A, 0xA5 as sent with their trigger bits, 0xA5 stamped with the pulse's edge (spec 4.4); at 8x, the reported cases at the top level (N_CH 8, ACC_W 32): 0x5A with a low pulse on the third to fifth tick samples of its seven-sample stop bit after data bit 7 = 0 and 0xA5 right behind, at 8.020 and 9.44 clocks a tick, a high pulse early in the start bit of 0x8D (3.3 clocks) and of 0x75 (9.44 clocks), and a high pulse on the third to fifth tick samples of the seven-sample start bits of 0xBF and 0x8D (8.020 clocks) and 0x75 (9.44 clocks), data bit 0 high: every record as sent, a hit, stamped at its own start edge; at the top level at 8.020 clocks two low pulses of 17 samples three high tick samples apart on an idle line: no record, no trigger; one, three high tick samples and 0x8D: 0x8D as sent, a hit, stamped with the pulse's edge (spec 4.4); a high pulse of every length under two ticks at every start clock of a start bit's first three tick periods, at every tick phase, after an idle gap and back to back, in runs of up to hundreds of such frames and in runs of up to five each followed at once by a clean frame: 4,653 frames at 3.3 clocks, 1,274 and 1,520 at 4.29, 5,522, 5,713 and 6,840 at 9.44, 1,080 and 1,354 at 115,200 baud (lengths 107 to 109) and 8,086 at 8.02: every record as sent (at 8.02 clocks, 54 of them with a seven-sample start bit and a pulse on exactly three of its tick samples); at every start-edge place whose start bit holds seven tick samples, a high pulse of every length from 1 to ceil(2P) clock samples on each three consecutive of its tick samples (from the first one's clock, or ending on the third one's), data bit 0 high and low, after an idle gap and right behind a clean frame, with a clean frame behind it: 12,740 frames (5,096 with a pulse) at 8.02 clocks, 9,120 at 9.44, and 3,140, 1,200 and 1,960 at 2.1, 2.2 and 2.6 clocks (at 2.1 also the long start whose start edge in reserve its re-qualification turns to, spec 4.3): every record as sent, stamped at its own start edge; the same start bits, data bit 0 high and low, right behind a frame whose last stop bit carries a low pulse of every length under two ticks at every start clock over its last three tick periods, with a clean frame behind: 26,376, 26,376, 10,080 and 23,520 frames at 2.05, 2.1, 2.2 and 2.6 clocks, every record as sent, stamped by spec 4.4's lock rule (the stop pulse's edge); at the top level (N_CH 8, ACC_W 32) such a frame 0x8D behind 0xA5 at 2.1 clocks: 0xA5 and 0x8D as sent, hits, 0x8D stamped with the pulse's edge; at 2.02, 2.03, 2.05, 2.09, 2.1, 2.2 and 2.6 clocks in 8N1, 8E1, 8O1, 8N2, 8E2 and 8O2, every seven-sample start bit with a high pulse under two ticks on exactly three of its tick samples, data bit 0 high and low, behind a frame whose last stop bit carries a low pulse of 1 to ceil(2P) clock samples from any clock of its last three tick periods up to its very last clock, with no idle line and with every whole number of clocks of idle line up to three tick periods, and a clean frame right behind: 925,776 frames in 308,592 such triples (47,118 seven-sample frames on the long start, 11,070 of them with the low run before the pulse not long; 187,716 stamped with the stop pulse's edge), every record as sent with its gap flag and the timestamp of spec 4.4's lock rule, 126 segments of them also equal to the model cycle by cycle (this bench is built without assertions); at the top level (N_CH 8, ACC_W 32) 0x8D behind 0xA5 with a low pulse in 0xA5's stop bit at 2.09 clocks right behind and after four clocks of idle line, and at 2.6 clocks after three: both as sent, hits, 0x8D stamped with the pulse's edge; receiver cases of the long start with its start edge in reserve (spec 4.3, "Which edge Y is"): passing on the next edge, turning to the start edge, deferred by one and two adoptions and held to a re-qualification in HUNT, a newest run settled high (a false start), disabled in a deferral: every frame as sent and as the model; starts deferred by one or two changing adoptions (spec 2.3, 4.3 "Deferred start") with a tick in an adoption cycle, in the start cycle or in neither, for the filter's start and the long start, with the re-qualification inside the deferral passing, failing and settled a clock later, a pulse under two ticks in a data bit at every placement or in the start bit, at 2.0, 2.1, 2.5 and 3.1 clocks: 394 receiver cases, every frame as sent and equal to the same line without the adoptions; on the channel, 2,000 frames with one pulse each at each of 2.0, 2.1, 2.5, 3.1 and 8.02 clocks, with changing applies (one to three in a row) around the starts: every record as sent and equal, record and completion cycle, to the same line without applies; at the top level 0x55 with a pulse in data bit 0, its start deferred by one adoption into a tick at 2 clocks and by two at 3.1 clocks: as sent, a hit; on an idle line, two low pulses under two ticks with three high tick samples between them and no frame: no record, in 441, 2,312 and 3,249 pairs at 3.3, 8.02 and 9.44 clocks; one such pulse, three high tick samples and a frame: 112, 1,360 and 1,900 frames as sent; a low pulse on every three consecutive tick samples of a last stop bit of seven or eight samples after a 0 data or parity bit (8N1, 8E1, 8O1), the next frame right behind: 154, 384, 372 and 156 frames at 3.3, 8.02, 9.44 clocks and 115,200 baud, every record as sent | `make test` (`test_glitch_filter`; `test_uart_rx` variant `os8`; `test_channel_rx` variants `t3_sweep_os16`, `t3_sweep_os8_a` to `t3_sweep_os8_d`, `os16`, `t3_os8`, `t3_start_os8_a` to `t3_start_os8_e`, `t3_start_runs_os8_a` to `t3_start_runs_os8_c`, `t3_stop_set_os8`, `t3_seven_os8_a` to `t3_seven_os8_c`, `t3_seven_stop_os8_a`, `t3_seven_stop_os8_b`, `t3_idle_os8`; `test_channel_sweep` variants `seven_stop_a`, `seven_stop_b`; `test_channel_cfg` variant `adopt_diff_os8`; `test_low_run`; `test_top_t3_glitch`; `test_top_t3_stop` variants `default`, `os8`, `os8_fast`; `test_top_t3_os8_cases`) |
| tick drift | none | 36,863 ticks in 1,000,000 clocks at `baud_inc` 618,475, equal to floor(N x inc / 2^24); the same rule at ACC_W 16 and 32 | `make test` (`test_tick_gen` variants) |
| coverage | 90% of lines and branches, every test-plan point | 1,116/1,116 lines and 500/500 branches of the `odeon_trig` units, shared ones included (one exclusion of two lines: the receiver's unreachable default state arm); all 83 test-plan points hit | `make coverage` |
| formal | key control properties proved | odeon_trig's and the shared units: 52 properties (and 13 lemmas) proved unbounded (PDR or k-induction), 33 cover points reached, on unit wrappers at small parameters, the buffer's item properties at ITEM_MAX 2 to 4 and its other properties also at DEPTH 16 (spec 10.1); the glitch filter for a pulse of any length and its set; the low-run measure exact against its definition at every increment (ACC_W 8) | `make formal` |
| mutants | 30 one-line faults, each caught | 30 of 30 caught (15 in control logic), none waived | `make mutants` (`tests/mutants/mutants.md`) |
| clock | 50 MHz closed on sky130hd, slow and fast corners, delays on all ports | with 4 ns maximum and 0 ns minimum delays on the synchronous ports, the flow's rules check passed: no router DRC violation after detailed routing, 0 antenna violations (189 diodes inserted); worst setup slack +3.70 ns (slow corner, 20 ns period; the path from `arm_i` through the hold buffers its 0 ns minimum delay needs into the trigger event counter), worst hold slack +0.11 ns (fast corner), no setup or hold violation; 3,539 hold buffers inserted, all at the clock tree (the ports' 0 ns minimum delays); 302,119 um^2 of cells after synthesis, 380,332 um^2 after routing at 51% utilization. At OVERSAMPLE 8 the synthesized netlist only (no layout): worst setup slack +5.15 ns at the slow corner on an `arm_i` path (into the record buffer), +8.38 ns on the paths into the channels, with ideal clocks and no wires | `make pnr` (run once, outside CI, at the default parameters, so OVERSAMPLE 16, and these constraints, on this release's RTL); at OVERSAMPLE 8 `make synth` with `VERILOG_TOP_PARAMS="OVERSAMPLE 8"`, then OpenSTA on its netlist with its SDC (outside make) |
| netlist | the synthesized netlist passes one top-level test and leaves reset from X with every control output known | 23 output fields in reset and 64 cycles after release: 1,495 checks, none X or Z; the smoke test's 24 records match the models | `make netlist` (after that `make pnr`, on its netlist) |
| SPI S1 | SCLK up to clk/4 with the filter off, zero bit errors over 2,000 random transfers per mode at the worst legal skew | 12.5 MHz, skew -18 ns / +38 ns: 0 bit errors in 2,000 transfers in each of modes 0 to 3; filter length 2 at its reduced limit (8.33 MHz): 0 errors in 250 transfers per mode; in the layout, the line paths from pin to first synchronizer flop (SCLK / CS / MOSI / MISO, late paths): slow corner data 0.56 / 0.44 / 0.57 / 0.50 ns, clock 1.88 / 1.85 / 1.87 / 1.87 ns, offset -1.31 / -1.41 / -1.30 / -1.37 ns, spread 0.11 ns with the early paths; fast corner data 0.22 / 0.16 / 0.22 / 0.18 ns, clock 0.77 / 0.76 / 0.76 / 0.76 ns, offset -0.55 / -0.60 / -0.55 / -0.58 ns, spread 0.05 ns; inside the 2 ns band of m that the constraints check (`doc/odeon_spi.rst` 8) with 0.16 ns to spare at the late end (fast corner) and 0.46 ns at the early end (slow corner) | `make test` (`test_spi_s1`); the line paths `make pnr BLOCK=spi` (its `line_paths.rpt`, on the layout of the SPI clock row) |
| SPI S2 | `trig_o` at most 3 clocks after the last bit's sampling edge on the synchronized clock, the same for every mode, width and pattern | 1 clock with the filter off (190 hits over patterns, n-th word and partial words, all modes and widths); 1 + L clocks with filter length L: met for L up to 2, missed for L of 3 and more (known issues) | `make test` (`test_spi_decode`) |
| SPI coverage | 90% of lines and branches, every test-plan point | 849/853 lines (99.5%) and 339/345 branches (98.3%) of the `odeon_spi` units, shared ones included, no exclusion; all 46 test-plan points hit | `make coverage` |
| SPI formal | (as above) | 42 properties (and 17 lemmas) of the SPI units proved unbounded, among them timestamp order of consecutive words for every input; 25 cover points reached (`doc/odeon_spi.rst` 10.1) | `make formal` |
| SPI mutants | 30 one-line faults on its own units, drawn once, half control | 29 of 30 caught by their tests, 1 (a default assignment every field of which is then set) proved equivalent by eqy; 15 in control logic; none waived | `make mutants` (`tests/mutants/mutants_spi.md`) |
| SPI clock | 50 MHz on sky130hd, slow and fast corners, delays on all ports | with 4 ns maximum and 0 ns minimum delays on the synchronous ports and the four line paths held to one 2 ns band (`doc/odeon_spi.rst` 8), the flow's rules check passed: no router DRC violation after detailed routing, 0 antenna violations (36 diodes inserted); worst setup slack +0.16 ns (fast corner, MOSI's line-path bound; +0.80 ns at the slow corner on the same bound, +4.16 ns on the clocked paths of the 20 ns period), worst hold slack +0.12 ns (fast corner; +0.46 ns at the slow corner, CS's line-path bound), no setup or hold violation; 2,465 hold buffers inserted (2,462 at the clock tree, 3 after global routing; the ports' 0 ns minimum delays); 242,506 um^2 of cells after synthesis, 304,396 um^2 after routing at 42% utilization | `make pnr BLOCK=spi` (run once, outside CI, on this RTL and constraints) |
| SPI netlist | as odeon_trig's | 24 output fields in reset and 64 cycles after release: 1,560 checks, none X or Z; the smoke test's 24 records (19 words, 4 pre-trigger) match the model | `make netlist BLOCK=spi` (after that `make pnr BLOCK=spi`) |
| I2C I1 | zero decode errors over 2,000 random transactions per speed mode at the I2C-bus specification's minimum timings, hold time 0, SDA from one clock before to one after the SCL fall, random stretching, filter at its default | 0 errors in 2,000 transactions in each of Standard-mode, Fast-mode and Fast-mode Plus; memory equals the model and sigrok-cli's decoder agrees on every condition and byte | `make test` (`test_i2c_i1` variants `fmp`, `fm_a`, `fm_b`, `sm_a` to `sm_d`) |
| I2C I2 | spikes up to 50 ns on either line never change a bit or make or hide a condition | 0 errors in 1,000 Fast-mode Plus and 500 Fast-mode transactions with three spikes of up to 50 ns each | `make test` (`test_i2c_i2` variants `fmp`, `fm`) |
| I2C I3 | `trig_o` a fixed number of clocks after the event at the filter output, at most 3, the same for every kind but where the condition qualification needs more | 1 clock for byte, NO_START and timeout triggers; 7 clocks for conditions (the qualification window, known issues); from the pin 4 + L and 10 + L clocks; at L = 0, 3 and 7 | `make test` (`test_i2c_latency`) |
| I2C clock | 50 MHz on sky130hd, slow and fast corners | synthesized netlist only (no layout): worst setup slack +4.57 ns (slow), +11.98 ns (fast); hold -0.03 ns at the fast corner on the synchronizer's flop pair with ideal clocks, before the flow's clock tree and hold repair | `make synth BLOCK=i2c`, then OpenSTA on its netlist with `flow/i2c/constraint.sdc` (outside make) |

What the releases were checked by: `.ci/run` (the test command above) in a
fresh clone, and `make pnr` (with its rules check) then `make netlist` once
per block on the RTL and constraints as they are now. odeon-spi's release
1.0 is the RTL, spec and figures above with the known issues below.

## Known issues

- T3 at OVERSAMPLE 8 is measured for one pulse per frame at nominal edge timing (a pulse on an idle line less than three ticks before a start edge counts as that frame's, `doc/spec.rst` 4.3, margins). Outside it, a probe outside the suite (`tests/unit/probe_channel_os8_rate.py`: Verilator, the channel alone at ACC_W 24; 20-frame back-to-back 8N1 segments from a fresh reset at a random tick phase, each frame with a high glitch of 1 to floor(2P) clock samples starting 1 to floor(3P) - 1 clocks after the first low sample of its start bit; a segment fails if any frame in it is not as sent; a seed per segment) found, of 500 segments per rate: at a tick period of 3.3 clocks none with a sender fast by up to 1%, 42 at +1.25%, 498 at +2% and all at +3%; at 8 clocks none up to +1.25%, 494 at +2% and all at +3%; with senders 2 or 3% slow, and with no glitches, none. With every bit edge displaced at random, uniformly within half a tick either way, and such a glitch in every start bit, none of 1,000 segments at 3.3 and 8 clocks and of 300 at 115,200 baud; within three quarters of a tick 8, 20 and 2; within one tick 65, 76 and 13.
- At OVERSAMPLE 8 a frame that starts on the filter's flip (not a long start) is placed two or three ticks before its own start edge when the previous frame's last stop bit carries a low pulse under two ticks and about one to three tick periods of idle line follow it: the pulse's edge, four or five ticks before the frame's, is the start edge, and the table of *Y* (`doc/spec.rst` 4.3) places the frame at `min(B, A + 2)` or at *A*. A pulse under two ticks in one of that frame's data, parity or stop bits can then change the bit or give a framing error (0x55 recorded as 0x51 at 2.09 clocks a tick, as 0x54 at 2.3 clocks, by the channel on such lines; in a sweep of the model outside the suite, 1,521 of 68,298 such lines at 2.09 to 6.2 clocks a tick, none with no idle line). A frame whose own pulse lies in its start bit is not affected. Not mended: placing such frames for the next edge would place a frame with a high pulse in the middle of its start bit five ticks late. The spec does not say either whose pulse a stop pulse is that ends on the stop bit's last clock with no idle line, so that it runs into the next start bit.
- At OVERSAMPLE 16 a start that a changing adoption defers counts its ticks from the cycle it comes in, as any start (`doc/spec.rst` 4.3, HUNT), so a tick in that cycle puts its samples one tick later than without the adoption, and can move the next frame's gap flag (the idle time behind it is one tick shorter); the receiver unit test's deferred cases at 16x (the stimuli of its 8x cases) decode as sent; not measured further.
- The 8x rate tolerance is lopsided (+3.5% / -5.25%): the vote's middle sample lies 4 to 5 ticks after the bit edge.
- T3 at OVERSAMPLE 8 is not met at tick periods under two clocks (above about 3.1 Mbaud, ticks on consecutive clocks): a tick in a frame's HUNT->START cycle is not counted (`doc/spec.rst` 4.3), so every sample of that frame comes one tick late, and a random probe outside the suite found pulses under two ticks changing a bit or losing a frame in 14 of 100 20-frame segments at a tick period of 1.3 clocks with a pulse in every second frame. The target's figures are measured at tick periods of 3.3 clocks and more.
- Records dropped just before a disarm show only in `ovf_o` unless the next record belongs to a frame captured before the disarm (only those are kept in the flush).
- The writer issues a burst at most every third cycle (its address arithmetic is pipelined): no limit at BURST_LEN 16; at BURST_LEN 1, one beat in three cycles with MAX_OUTSTANDING 2, and with MAX_OUTSTANDING 1, where each burst also waits for the previous response, one beat in five cycles with a slave that accepts at once and answers in the cycle after the last beat.
- `test_top_ts_wrap` deposits the controller's timestamp counter; Verilator ignores the scope of `$assertoff`, so every assertion in the design is off for the few cycles around the deposit.
- Formal: the writer is proved at BURST_LEN 4, MAX_OUTSTANDING 2 (its default parameters did not finish within the target's time limit); the trigger address value is checked in simulation only, its valid flag is proved.
- odeon-spi S2 is missed with a line filter of length 3 or more: the trigger comes 1 + L clocks after the synchronized sampling edge (4 to 16 clocks), since a filtered edge shows only after L samples; with the filter off or at L 1 and 2 it is met.
- odeon-spi records keep 34 bits of the timestamp (they wrap after 344 s; a reader unwraps them in order, `doc/odeon_spi.rst` 6.1): a 40-bit timestamp does not fit beside the word, its fields and the common item bit.
- odeon-spi: stray clock edges are counted and flagged on the next transfer's first word but trigger nothing.
- odeon-spi: a word's timestamp is never early but is late by the bounce when its first edge bounces inside the filter (`doc/odeon_spi.rst` 4.4); such a word may be kept although its edge came just before the arm.
- odeon-spi: an apply that changes the settings waits for a cycle in which no line filter holds a change (`doc/odeon_spi.rst` 2.2); on a bus with another device's continuous traffic it waits until that traffic pauses, without limit.
- odeon-spi needs PRE_DEPTH 2 or more (a word is an item of two records), checked at elaboration.
- cocotbext-spi 0.5.0 does not import under cocotb 2.1 as published, so the SPI bench supplies the two cocotb 1.x names it needs.
- `make pnr` and `make netlist` are not part of CI: their figures above are from one run each and are not re-measured per landing.
- CI's time is measured once per landing: 16 min 38 s on eight cores and 1 h 05 min on two on this tree, where the previous release's tree took 32 min and 1 h 56 min on the same machine with a suite of nearly the same size (688 cases then, 700 now); the cause of that difference was not traced, so the two-core margin rests on this one measurement. The target-3 sweeps (`test_channel_rx` variants `t3_sweep_*`) and the rate tests at 115,200 baud are the longest jobs.
- Items (`doc/spec.rst` 7.5): an item may span two bursts, so after a bus error memory below `wr_ptr_o` may end with the first records of an item whose rest was not acknowledged (its last record there has `item_cont` 1). The item properties are proved by PDR at PRE_DEPTH 2 and 4 only (ITEM_MAX 2 to 4), not at PRE_DEPTH 32.
- odeon-i2c has no coverage, formal proofs, mutants or layout yet (only `make synth`), and its cover points are exercised by named tests, not measured by bound cover properties.
- odeon-i2c: a START, repeated START or STOP (and a partial byte cut by one) fires `trig_o` Q + 1 = 7 clocks after its SDA edge at the filter output, not 1: a condition is known only once SCL has stayed high 6 cycles after the edge (`doc/odeon_i2c.rst` 4.2, 8.3); byte, NO_START and timeout triggers come 1 clock after their event.
- odeon-i2c: with `bus_timeout` 0 a bus stuck inside a transaction holds a changing apply until its STOP (a disable is adopted at once in any state); a filter-length change blinds the decoder for 8 cycles; a spike next to an edge moves that event's timestamp by up to 3 clocks; spikes on both lines at one edge, or two spikes on one line within 2L + 1 samples, are outside the spike margins (`doc/odeon_i2c.rst` 4.3); traffic after an Hs-mode master code is not decoded.
- cocotbext-i2c 0.1.2 runs SCL at half the rate asked for and leaves half a bit of bus-free time after its STOP, so the bench waits between its transactions; the minimum-timing traffic of I1 and I2 comes from the bench's own driver.
- odeon-dht and odeon-a429 are in RTL with their specs, models and tests, but most of their tests are not in `make test` yet (of odeon-dht's, only `test_dht_line_filter` and `test_dht_lone_pulse`; of odeon-a429's, only the word receiver's unit tests `test_a429_word_rx` and `test_a429_word_rx_gap`, and the short top-level tests `test_a429_gap_ref`, the gap check's reference after every way a word ends, and `test_a429_held`, every way a word ends stored once as sent): their target benches are too slow (odeon-dht's D1 needs about 25 CPU-hours at the bench's 30,000 clocks a second, odeon-a429's A1 about 1.5 to 2 CPU-hours per low-speed extreme), so D1 to D3 and A1 to A3 are not measured by the suite (outside it: one D1 slice of 800 DHT22 readings with 0 errors, and a 20-word A1 trial, on earlier RTL); neither block has coverage, formal proofs, mutants or layout (only `make synth`).
- odeon-a429: `test_a429_smoke` variant n8 (outside the suite) fails its check against the words sent, on channels 4 and 7, while memory equals the model: at PRE_DEPTH 8 the pre-trigger buffer keeps the newest four items (`doc/spec.rst` 7.5), so the first word of those two channels is rightly not stored, and the check expects every word sent; a fault of the test, not yet mended.
- odeon-dht: runs of the verifier's tests outside the suite found a reader unit-test mismatch not yet diagnosed, and the model still on the DHT11 windows from before the review fix; both open.
