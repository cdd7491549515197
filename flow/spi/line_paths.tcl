# odeon_spi's four line paths in the final layout, pin to first synchronizer
# flop, at each corner: data delay, clock latency at that flop, their
# difference (the sampling offset) and its spread over the lines.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc ns { seconds } { return [format %.3f [expr { $seconds * 1e9 }]] }

set lines {sclk_i cs_ni mosi_i miso_i}
set out [open $::env(REPORTS_DIR)/line_paths.rpt w]
puts $out "Line paths, pin to first synchronizer flop (ns): data from the input delay"
puts $out "(the driving cell's delay in), clock from the clock pin; late: max paths"
puts $out "and the set_max_delay check's slack, early: min paths and set_min_delay's."
puts $out [format "%-6s %-7s %-6s %6s %6s %7s %6s" corner line path data clock offset slack]
foreach corner $::env(CORNERS) {
  set late {}
  set early {}
  foreach line $lines {
    foreach min_max {max min} path_name {late early} {
      set path_end [find_timing_paths -from [get_ports $line] -path_delay $min_max \
        -corner $corner]
      # Without its own path delay check a line is not bounded: fail.
      if { $path_end == "" || ![$path_end is_path_delay] } {
        error "$line: no set_${min_max}_delay check at the $corner corner"
      }
      set path [$path_end path]
      set data [expr { [$path arrival] - [[$path start_path] arrival] }]
      set clock [[$path_end target_clk_path] arrival]
      set offset [expr { $data - $clock }]
      lappend $path_name $offset
      puts $out [format "%-6s %-7s %-6s %6s %6s %7s %6s" $corner $line $path_name \
        [ns $data] [ns $clock] [ns $offset] [ns [$path_end slack]]]
    }
  }
  set spread [expr { [tcl::mathfunc::max {*}$late] - [tcl::mathfunc::min {*}$early] }]
  puts $out "$corner spread (latest late offset less earliest early offset): [ns $spread]"
}
close $out
puts [exec cat $::env(REPORTS_DIR)/line_paths.rpt]
