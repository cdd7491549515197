// Test-plan cover points of the configuration shadow, observed on its own
// signals; bound into every ot_cfg_shadow of a coverage build.
module ot_cfg_shadow_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic apply_i,
    input logic waiting   // some channel's flag is set and it does not adopt now
);

  cp_cfg_apply_twice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_i && waiting);

endmodule

bind ot_cfg_shadow ot_cfg_shadow_cover u_cover (
    .*,
    .waiting((pend_q & ~adopt_i) != '0)
);
