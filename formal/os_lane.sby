# os_lane: the word holds exactly the bits received since the clear at their
# positions, and each element's match is the masked compare of those bits
# with its pattern word. Run from this directory (make formal does). prove:
# with the lemmas behind it (h_*), by 2-step induction (PDR did not finish
# within two minutes on the stored pattern words).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 120
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_pkg.sv os_pkg.sv os_lane.sv fv_os_lane.sv --top fv_os_lane
prep -top fv_os_lane

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/spi/os_pkg.sv
../rtl/spi/os_lane.sv
fv_os_lane.sv
