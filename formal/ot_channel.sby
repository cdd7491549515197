# ot_channel: the active configuration changes only at a receiver idle point.
# Run from this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_pkg.sv ot_sync_2ff.sv ot_tick_gen.sv ot_glitch_filter.sv ot_uart_rx.sv ot_trig_match.sv ot_channel.sv fv_ot_channel.sv --top fv_ot_channel --allow-hierarchical-const
prep -top fv_ot_channel

[files]
../rtl/ot_pkg.sv
../rtl/ot_assert.svh
../rtl/ot_sync_2ff.sv
../rtl/ot_tick_gen.sv
../rtl/ot_glitch_filter.sv
../rtl/ot_uart_rx.sv
../rtl/ot_trig_match.sv
../rtl/ot_channel.sv
fv_ot_channel.sv
