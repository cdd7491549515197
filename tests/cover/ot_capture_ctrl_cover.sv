// Test-plan cover points of the capture controller, observed on its own
// signals; bound into every ot_capture_ctrl of a coverage build.
module ot_capture_ctrl_cover
  import ot_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input cap_state_e state_q,
    input cap_state_e state_d,
    input logic       arm_req,
    input logic       arm_start,
    input logic       halting,
    input logic       ring_off,
    input logic       ring_empty_i
);

  logic dropped_q;  // an arm request was dropped at a halt and no arm took effect since

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (arm_start) begin
      dropped_q <= 1'b0;
    end else if (halting && arm_req) begin
      dropped_q <= 1'b1;
    end
  end

  cp_halt_drops_arm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_start && state_q == CAP_HALTED
                  && dropped_q);
  // A flush with records in the buffer and no memory ring ends.
  cp_flush_no_ring :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == CAP_FLUSH
                  && state_d == CAP_IDLE && ring_off && !ring_empty_i);

endmodule

bind ot_capture_ctrl ot_capture_ctrl_cover u_cover (.*);
