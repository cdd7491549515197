// Pending configuration: the copy of cfg_i taken on apply, with one pending
// flag per channel that the channel clears when it adopts at an idle point.
`include "ot_assert.svh"

module ot_cfg_shadow #(
    parameter int unsigned N_CH = ot_uart_pkg::NChDefault,
    parameter type cfg_t = ot_uart_pkg::cfg_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cfg_t            cfg_i,
    input  logic            apply_i,
    input  logic [N_CH-1:0] adopt_i,
    output logic [N_CH-1:0] pend_o,
    output cfg_t            pend_cfg_o
);

  localparam cfg_t CfgReset = '{
      ch: '{default: ot_uart_pkg::ChCfgReset},
      glb: ot_pkg::GlbCfgReset
  };

  cfg_t            pend_cfg_q;
  logic [N_CH-1:0] pend_q;

  // The latest apply wins: a later apply before adoption replaces the copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_cfg_q <= CfgReset;
    end else if (apply_i) begin
      pend_cfg_q <= cfg_i;
    end
  end

  // An apply in the adoption cycle keeps the flag set, so the channel picks
  // up the newer copy at its next idle point.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      pend_q <= {N_CH{apply_i}} | (pend_q & ~adopt_i);
    end
  end

  assign pend_o     = pend_q;
  assign pend_cfg_o = pend_cfg_q;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(cfg_t) == N_CH * $bits(ot_uart_pkg::ch_cfg_t) + $bits(ot_pkg::glb_cfg_t))
    else $fatal(1, "ot_cfg_shadow: cfg_t must hold N_CH channel parts and one global part");
  end

  `OT_ASSERT(a_apply_sets_all, apply_i |=> pend_o == '1)
  `OT_ASSERT(a_apply_loads_copy, apply_i |=> pend_cfg_o == $past(cfg_i))
  `OT_ASSERT(a_copy_held, !apply_i |=> pend_cfg_o == $past(pend_cfg_o))
  // The flag rule as one Boolean expression: an apply sets every flag, an
  // adoption alone clears its own, whether or not it changed the settings.
  // An apply held during reset is not taken.
  logic [N_CH-1:0] pend_next;
  assign pend_next = {N_CH{apply_i}} | (pend_o & ~adopt_i);
  `OT_ASSERT(a_flag_rule, pend_o == ($past(rst_ni) ? $past(pend_next) : '0))
  for (genvar ch = 0; ch < N_CH; ch++) begin : g_flag_check
    `OT_ASSERT(a_adopt_clears, adopt_i[ch] && !apply_i |=> !pend_o[ch])
    `OT_ASSERT(a_flag_held, !adopt_i[ch] && !apply_i |=> pend_o[ch] == $past(pend_o[ch]))
  end
`endif

endmodule
