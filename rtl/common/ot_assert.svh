// Concurrent assertion macro shared by every unit. Checks are off in reset
// and at time 0, where Verilator's start-up evaluation can see a clock edge
// while the ports still hold their random start-up values.
`ifndef OT_ASSERT_SVH
`define OT_ASSERT_SVH
`define OT_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || $time == 0) (prop));
`endif
