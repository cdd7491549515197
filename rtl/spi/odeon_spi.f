// odeon-spi file list, in compile order; paths relative to this file. The
// shared units come first, from the odeon-trig folder.
+incdir+..
../ot_pkg.sv
../ot_sync_2ff.sv
../ot_ram_1r1w.sv
../ot_rec_ring.sv
../ot_capture_ctrl.sv
../ot_axi_writer.sv
os_pkg.sv
os_line_filter.sv
os_decoder.sv
os_lane.sv
os_trig_match.sv
os_cfg_shadow.sv
os_rec_pack.sv
odeon_spi.sv
