# odeon_spi timing: one 50 MHz clock, delays on every port. The four SPI
# lines are asynchronous and reach only the synchronizer's first flops.
set clk_period 20.0
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# Maximum delay: a fifth of the period outside the block on every input and
# output, the external launching or capturing path's share of the cycle.
set io_delay [expr {$clk_period * 0.2}]
set line_inputs [get_ports {sclk_i cs_ni mosi_i miso_i}]
set sync_inputs [delete_from_list [all_inputs] [concat [get_ports clk_i] $line_inputs]]

# The asynchronous lines keep the one delay as maximum and minimum: their
# capture is a clock-domain crossing that the synchronizer resolves, so a
# minimum figure would describe no real driver.
set_input_delay $io_delay -clock clk $line_inputs

# The decoder takes each data bit from the clock edge that first sees SCLK at
# its new level (doc/odeon_spi.rst section 8), so the four lines must reach
# their synchronizer's first flops alike: how far apart they arrive there is
# part of that section's sampling allowance m = 2 ns. A path delay check from
# an input port counts the input delay and the capturing flop's clock
# latency, setup or hold time and clock uncertainty, so the two below hold
# each line's sampling window at that flop, jitter included, inside one band
# of m at both corners: the lines' spread, their flops' windows and the
# jitter fit in m together. The band sits where the clock tree puts the
# lines: the clock reaches those flops about 0.8 ns (fast) to 1.9 ns (slow)
# after its pin, each line 0.2 to 0.6 ns after its own.
set line_band_early -2.1
set line_band_late -0.1
set_max_delay [expr {$io_delay + $line_band_late}] -from $line_inputs
set_min_delay [expr {$io_delay + $line_band_early}] -from $line_inputs

# The synchronous inputs (rst_ni's synchronous release, cfg_i, cfg_apply_i,
# arm_i, axi_rsp_i) are launched by clk_i flops outside the block. Their
# earliest change after the edge is the driving flop's minimum clock-to-q less
# the clock skew between that flop and this block's clock pin; 0 ns takes the
# skew as cancelling the whole clock-to-q, the safe figure while the
# integrator's clock tree is unknown.
set_input_delay -max $io_delay -clock clk $sync_inputs
set_input_delay -min 0.0 -clock clk $sync_inputs

# Every output is captured by a clk_i flop outside the block. The minimum
# output delay is that receiver's hold requirement taken negative, plus the
# board's minimum wire delay; 0 ns asks the output to stay stable to the
# capturing edge itself, which covers any receiver whose hold time is zero or
# negative.
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0.0 -clock clk [all_outputs]
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_2 [delete_from_list [all_inputs] [get_ports clk_i]]
