// Test-plan cover points across units, observed on the top's own signals;
// bound into odeon_trig in a coverage build.
module odeon_trig_cover
  import ot_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       cfg_apply_i,
    input logic       adopt_some,   // some channel adopts in this cycle
    input logic       pend_other,   // some channel's flag stays set (a frame in progress)
    input cap_state_e cap_state,
    input logic       ring_filled   // retained records plus one fill the memory ring
);

  // The cycle after an apply one channel adopts while another is in a frame.
  cp_cfg_apply_midframe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_apply_i ##1 (adopt_some && pend_other));
  // At the trigger the records retained before it and the trigger record
  // fill the memory ring, so it wraps in the first bursts after the trigger.
  cp_mem_wrap_at_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_state == CAP_PRETRIG ##1
                  (cap_state == CAP_TRIGGERED && ring_filled));

endmodule

bind odeon_trig odeon_trig_cover u_cover (
    .*,
    .adopt_some(adopt != '0),
    .pend_other((pend & ~adopt) != '0),
    .ring_filled(glb_cfg.ring_size[AxiAddrW-1:3] != '0
                 && 33'(held) + 33'd1 >= {4'd0, glb_cfg.ring_size[AxiAddrW-1:3]})
);
