# ot_axi_writer: AXI4 write rules at the ports, reads only of available
# entries. Run from this directory (make formal does). prove: every property
# but the ring end, by PDR; prove_ring_end: the ring end with the invariants
# behind it (h_*), by 4-step induction.
[tasks]
prove
prove_ring_end
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 600
prove: mode prove
prove_ring_end: mode prove
prove_ring_end: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_ring_end: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_pkg.sv ot_axi_writer.sv fv_ot_axi_writer.sv --top fv_ot_axi_writer
prep -top fv_ot_axi_writer
prove: chformal -assert -remove c:p_aw_in_ring c:h_* %u
prove_ring_end: chformal -assert -remove c:* c:p_aw_in_ring c:h_* %u c:p_open_max %u %d

[files]
../rtl/ot_pkg.sv
../rtl/ot_assert.svh
../rtl/ot_axi_writer.sv
fv_ot_axi_writer.sv
