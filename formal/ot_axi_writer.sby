# ot_axi_writer: AXI4 write rules at the ports, reads only of available
# entries, the trigger address's valid flag. Run from this directory (make
# formal does). prove: the AXI4 and buffer rules but the ring end, by PDR;
# prove_trig: the trigger address's valid flag (p_trig_*), by PDR, on its own
# so that each search stays short; prove_ring_end: the ring end with the
# invariants behind it (h_*), by 4-step induction.
[tasks]
prove
prove_trig
prove_ring_end
cover

[options]
# A task still running after this many seconds fails (TIMEOUT).
timeout 600
prove: mode prove
prove_trig: mode prove
prove_ring_end: mode prove
prove_ring_end: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
prove_trig: abc pdr
prove_ring_end: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang ot_pkg.sv ot_axi_writer.sv fv_ot_axi_writer.sv --top fv_ot_axi_writer
prep -top fv_ot_axi_writer
prove: chformal -assert -remove c:p_aw_in_ring c:h_* %u c:p_trig_* %u
prove_trig: chformal -assert -remove c:* c:p_trig_* %d
prove_ring_end: chformal -assert -remove c:* c:p_aw_in_ring c:h_* %u c:p_open_max %u %d

[files]
../rtl/common/ot_pkg.sv
../rtl/common/ot_assert.svh
../rtl/common/ot_axi_writer.sv
fv_ot_axi_writer.sv
