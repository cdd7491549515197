// odeon-spi file list, in compile order; paths relative to this file. The
// shared units come first, from the common folder.
+incdir+../common
../common/ot_pkg.sv
../common/ot_sync_2ff.sv
../common/ot_ram_1r1w.sv
../common/ot_rec_ring.sv
../common/ot_capture_ctrl.sv
../common/ot_axi_writer.sv
../common/ot_capture_path.sv
os_pkg.sv
os_line_filter.sv
os_decoder.sv
os_lane.sv
os_trig_match.sv
os_cfg_shadow.sv
os_rec_pack.sv
odeon_spi.sv
