// odeon-trig file list, in compile order; paths relative to this file. The
// shared units come first, from the common folder.
+incdir+../common
../common/ot_pkg.sv
../common/ot_sync_2ff.sv
../common/ot_ram_1r1w.sv
../common/ot_rec_ring.sv
../common/ot_capture_ctrl.sv
../common/ot_axi_writer.sv
../common/ot_capture_path.sv
ot_uart_pkg.sv
ot_tick_gen.sv
ot_low_run.sv
ot_glitch_filter.sv
ot_uart_rx.sv
ot_trig_match.sv
ot_cfg_shadow.sv
ot_channel.sv
ot_rec_pack.sv
odeon_trig.sv
