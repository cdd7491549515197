# ot_channel: the active configuration changes only at a receiver idle point;
# an unchanged adoption never clears the trigger history. Run from this
# directory (make formal does). prove: every property but the clear's, by
# PDR; prove_clear: the clear only with a change, by 4-step induction (PDR
# does not finish on the wide configuration compare).
[tasks]
prove
prove_clear
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
prove_clear: mode prove
prove_clear: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
prove_clear: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_pkg.sv ot_uart_pkg.sv ot_sync_2ff.sv ot_tick_gen.sv ot_low_run.sv ot_glitch_filter.sv ot_uart_rx.sv ot_trig_match.sv ot_channel.sv fv_ot_channel.sv --top fv_ot_channel --allow-hierarchical-const
prep -top fv_ot_channel
prove: chformal -assert -remove c:p_clear_only_on_change
prove_clear: chformal -assert -remove c:* c:p_clear_only_on_change %d

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/uart/ot_uart_pkg.sv
../rtl/common/ot_sync_2ff.sv
../rtl/uart/ot_tick_gen.sv
../rtl/uart/ot_low_run.sv
../rtl/uart/ot_glitch_filter.sv
../rtl/uart/ot_uart_rx.sv
../rtl/uart/ot_trig_match.sv
../rtl/uart/ot_channel.sv
fv_ot_channel.sv
