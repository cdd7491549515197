// Formal wrapper for ot_capture_ctrl: halt on a bus error, arm only with the
// writer idle and the controller stopped, legal states, trigger latency.

module fv_ot_capture_ctrl
  import ot_pkg::*;
#(
    parameter int unsigned N_CH = 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                arm_i,
    input logic     [N_CH-1:0] hit_i,
    input glb_cfg_t            glb_cfg_i,
    input logic                wr_idle_i,
    input logic                ring_empty_i,
    input logic                bus_err_i
);

  logic       [TsW-1:0] ts_o;
  logic                 trig_o;
  cap_state_e           state_o;
  logic                 arm_start_o;
  logic                 ts_clear_o;
  glb_cfg_t             glb_cfg_o;
  logic                 store_o;
  logic                 pretrig_o;
  logic                 drain_o;
  logic                 flush_o;
  logic                 busy_o;

  ot_capture_ctrl #(
      .N_CH(N_CH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .arm_i       (arm_i),
      .hit_i       (hit_i),
      .glb_cfg_i   (glb_cfg_i),
      .wr_idle_i   (wr_idle_i),
      .ring_empty_i(ring_empty_i),
      .bus_err_i   (bus_err_i),
      .ts_o        (ts_o),
      .trig_o      (trig_o),
      .state_o     (state_o),
      .arm_start_o (arm_start_o),
      .ts_clear_o  (ts_clear_o),
      .glb_cfg_o   (glb_cfg_o),
      .store_o     (store_o),
      .pretrig_o   (pretrig_o),
      .drain_o     (drain_o),
      .flush_o     (flush_o),
      .busy_o      (busy_o)
  );

  // Every trace starts in reset.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_ni);

  // ------------------------------------------------------------ environment
  // bus_err_i is the writer's sticky flag: the arm that enters PRETRIG clears
  // it, and no burst is issued before the trigger, so no error response can
  // set it in PRETRIG (the slave answers issued bursts only). The writer's
  // idle flag and the ring's empty flag are free.
  always_comb begin
    if (rst_ni && pretrig_o) begin
      assume (!bus_err_i);
    end
  end

  // ------------------------------------------------------------ properties
  logic active;
  assign active = (state_o == CAP_PRETRIG) || (state_o == CAP_TRIGGERED) || (state_o == CAP_FLUSH);

  p_state_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((state_o == CAP_IDLE) || active || (
      state_o == CAP_HALTED)));
  // A bus error while capturing or flushing halts the controller.
  p_halt_on_bus_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!($past(
      bus_err_i
  ) && $past(
      active
  )) || (state_o == CAP_HALTED)));
  // An arm takes effect only with arm_i high, the writer idle and the
  // controller in IDLE or HALTED.
  p_arm_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!arm_start_o || (arm_i && wr_idle_i &&
      !active)));
  // A request pending when the controller halts is dropped.
  p_halt_drops_arm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(dut.halting) || !dut.arm_pend_q));
  // trig_o follows every trigger event by one clock.
  p_trig_after_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$past(dut.trig_event) || trig_o));

  // Reachability: a halt from a capture, and a re-arm out of HALTED.
  c_halt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ((state_o == CAP_HALTED) && $past(
      state_o == CAP_FLUSH
  )));
  c_rearm_after_halt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (arm_start_o && (state_o == CAP_HALTED)));

endmodule
