# os_decoder with os_cfg_shadow, which drives its settings: the bus settings
# change only at an idle point and with a difference, transfer framing,
# word-done spacing, count and flag bounds, the first word, stale words at an
# arm. Run from this directory (make formal does). prove: every property with
# the lemmas behind it (h_*), by 3-step induction (PDR did not finish within
# two minutes on the wide configuration compare).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 120
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_pkg.sv os_pkg.sv os_cfg_shadow.sv os_decoder.sv fv_os_decoder.sv --top fv_os_decoder
prep -top fv_os_decoder

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/spi/os_pkg.sv
../rtl/spi/os_cfg_shadow.sv
../rtl/spi/os_decoder.sv
fv_os_decoder.sv
