# ot_low_run with the tick generator: long_o is 1 exactly when the present
# low run's clocks times the increment reach two tick periods, against a
# reference product; once 1 it stays 1 while the line stays low. Run from
# this directory (make formal does). prove: the unit's properties by PDR,
# against the reference's sum form; prove_ref: that form equals the clock
# count times the increment, by induction (PDR finds no invariant across
# the multiplier).
[tasks]
prove
prove_ref
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
prove_ref: mode prove
prove_ref: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_ref: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_tick_gen.sv ot_low_run.sv fv_ot_low_run.sv --top fv_ot_low_run
prep -top fv_ot_low_run
prove: chformal -assert -remove c:h_ref_*
prove_ref: chformal -assert -remove c:* c:h_ref_* %d

[files]
../rtl/common/ot_assert.svh
../rtl/uart/ot_tick_gen.sv
../rtl/uart/ot_low_run.sv
fv_ot_low_run.sv
