# os_rec_pack: every accepted word gives exactly its records, MOSI before
# MISO, none dropped or invented, each with its own word's fields, the
# trigger bit only in the first. Run from this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 120
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_pkg.sv os_pkg.sv os_rec_pack.sv fv_os_rec_pack.sv --top fv_os_rec_pack
prep -top fv_os_rec_pack

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/spi/os_pkg.sv
../rtl/spi/os_rec_pack.sv
fv_os_rec_pack.sv
