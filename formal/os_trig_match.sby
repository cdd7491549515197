# os_trig_match: a hit only in a word-done cycle and never on a stale word,
# a full word's hit exactly by the sequence rule, a partial word's only by
# its enable. Run from this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 120
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_pkg.sv os_pkg.sv os_trig_match.sv fv_os_trig_match.sv --top fv_os_trig_match
prep -top fv_os_trig_match

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/spi/os_pkg.sv
../rtl/spi/os_trig_match.sv
fv_os_trig_match.sv
