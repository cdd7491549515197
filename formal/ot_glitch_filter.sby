# ot_glitch_filter: from a saturated count, a pulse of any length flips the
# output only when it covers three tick samples and one clock sample beyond
# them; a flip comes on the third tick sample against the output at the
# earliest; a set leaves the output high and the count saturated. Run from
# this directory (make formal does).
[tasks]
prove
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang ot_glitch_filter.sv fv_ot_glitch_filter.sv --top fv_ot_glitch_filter
prep -top fv_ot_glitch_filter

[files]
../rtl/common/ot_assert.svh
../rtl/uart/ot_glitch_filter.sv
fv_ot_glitch_filter.sv
