# ot_rec_ring: pointer bounds and pre-trigger retention.
# Run from this directory (make formal does). prove: PRE_DEPTH 4 (the
# pointer logic is the same for every power of two); prove_default: 32.
[tasks]
prove
prove_default
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
prove_default: mode prove
prove_default: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_default: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring
cover: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring
prove_default: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=32
prep -top fv_ot_rec_ring

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/common/ot_ram_1r1w.sv
../rtl/common/ot_rec_ring.sv
fv_ot_rec_ring.sv
