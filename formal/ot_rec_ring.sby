# ot_rec_ring: pointer bounds, pre-trigger retention and whole items.
# Run from this directory (make formal does). prove: PRE_DEPTH 4 (the
# pointer logic is the same for every power of two); prove_default: 32;
# prove_items: items of up to 3 records at PRE_DEPTH 4; prove_items_max:
# up to 4, the limit; prove_items_min: up to 2 at PRE_DEPTH 2, the smallest
# that allows items; prove_depth: PRE_DEPTH 1 in a buffer of 16 entries, the
# capture path's DEPTH for eight lanes, above 2 x PRE_DEPTH.
[tasks]
prove
prove_default
prove_items
prove_items_max
prove_items_min
prove_depth
cover
cover_items

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 300
prove: mode prove
prove_default: mode prove
prove_default: depth 3
prove_items: mode prove
prove_items_max: mode prove
prove_items_min: mode prove
prove_depth: mode prove
cover: mode cover
cover: depth 16
cover_items: mode cover
cover_items: depth 20

[engines]
prove: abc pdr
prove_default: smtbmc bitwuzla
prove_items: abc pdr
prove_items_max: abc pdr
prove_items_min: abc pdr
prove_depth: abc pdr
cover: smtbmc yices
cover_items: smtbmc yices

[script]
prove: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring
cover: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring
prove_default: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=32
prove_items: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=4 -G ITEM_MAX=3
cover_items: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=4 -G ITEM_MAX=3
prove_items_max: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=4 -G ITEM_MAX=4
prove_items_min: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=2 -G ITEM_MAX=2
prove_depth: read_slang ot_pkg.sv ot_ram_1r1w.sv ot_rec_ring.sv fv_ot_rec_ring.sv --top fv_ot_rec_ring -G PRE_DEPTH=1 -G DEPTH=16
prep -top fv_ot_rec_ring

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/common/ot_ram_1r1w.sv
../rtl/common/ot_rec_ring.sv
fv_ot_rec_ring.sv
