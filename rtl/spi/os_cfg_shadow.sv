// SPI configuration: the pending copy of cfg_i taken on apply, and the
// active bus copy, which adopts the clamped pending bus part at an idle
// point (no transfer in progress, no line change inside a filter), or at
// once when it would not change.
`include "ot_assert.svh"

module os_cfg_shadow
  import os_pkg::*;
#(
    parameter type cfg_t = os_pkg::os_cfg_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  cfg_t             cfg_i,
    input  logic             apply_i,
    input  logic             idle_i,
    output logic             pend_o,
    output logic             adopt_o,
    output logic             change_o,
    output os_bus_cfg_t      bus_cfg_o,
    output ot_pkg::glb_cfg_t glb_cfg_o
);

  cfg_t        pend_cfg_q;
  logic        pend_q;
  os_bus_cfg_t bus_cfg_q;
  os_bus_cfg_t bus_pend_clamped;
  logic        same;
  logic        adopt;
  logic        change;

  assign bus_pend_clamped = os_clamp(pend_cfg_q.bus);
  assign same             = bus_pend_clamped == bus_cfg_q;
  assign adopt            = pend_q && (idle_i || same);
  assign change           = adopt && !same;

  // The latest apply wins: a later apply before adoption replaces the copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_cfg_q <= OsCfgReset;
    end else if (apply_i) begin
      pend_cfg_q <= cfg_i;
    end
  end

  // An apply in the adoption cycle keeps the flag set, so the newer copy is
  // adopted at the next idle point.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else begin
      pend_q <= apply_i || (pend_q && !adopt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_cfg_q <= OsBusCfgReset;
    end else if (change) begin
      bus_cfg_q <= bus_pend_clamped;
    end
  end

  assign pend_o    = pend_q;
  assign adopt_o   = adopt;
  assign change_o  = change;
  assign bus_cfg_o = bus_cfg_q;
  assign glb_cfg_o = pend_cfg_q.glb;

`ifndef SYNTHESIS
  initial begin
    assert ($bits(cfg_t) == $bits(os_cfg_t))
    else $fatal(1, "os_cfg_shadow: cfg_t must be os_cfg_t");
  end

  `OT_ASSERT(a_change_only_idle, change |-> idle_i)
  // The active copy holds only values the clamp can give.
  logic active_legal;
  assign active_legal = (bus_cfg_q.width >= WidthW'(WidthMin))
      && (bus_cfg_q.width <= WidthW'(WidthMax)) && (bus_cfg_q.pat_len <= PatLenW'(PatWords))
      && (bus_cfg_q.rec_lines inside {REC_BOTH, REC_MOSI, REC_MISO});
  `OT_ASSERT(a_active_legal, active_legal)
  `OT_ASSERT(a_active_held, !change |=> (bus_cfg_q == $past(bus_cfg_q)))
  // The change strobe clears the decoder's word state and the trigger
  // history, so it comes only with settings that differ; and after every
  // adoption, changing or not, the active copy is the clamped pending bus
  // part (the latest apply): an unchanged adoption never hides a difference.
  `OT_ASSERT(a_change_differs, change |=> (bus_cfg_q != $past(bus_cfg_q)))
  `OT_ASSERT(a_adopt_takes_latest, adopt |=> (bus_cfg_q == os_clamp($past(pend_cfg_q.bus))))
`endif

endmodule
