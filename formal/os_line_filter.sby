# os_line_filter: a level passes exactly once the line has held it for the
# filter length, so shorter pulses never pass, for any length history. Run from
# this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 120
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_pkg.sv os_pkg.sv os_line_filter.sv fv_os_line_filter.sv --top fv_os_line_filter
prep -top fv_os_line_filter

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/spi/os_pkg.sv
../rtl/spi/os_line_filter.sv
fv_os_line_filter.sv
