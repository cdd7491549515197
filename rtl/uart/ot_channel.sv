// One receive channel: synchronizer, tick generator, glitch filter, UART
// receiver and trigger matcher, with the active configuration that the
// channel adopts from the pending copy at a receiver idle point, and the
// capture hooks: the fire gate on the record's trigger flag, frames in flight.
`include "ot_assert.svh"

module ot_channel
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned OVERSAMPLE = OversampleDefault,
    parameter int unsigned ACC_W = AccWDefault
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rx_i,
    input  ch_cfg_t           pend_cfg_i,
    input  logic              pend_i,
    input  logic    [TsW-1:0] ts_i,
    input  logic              ts_clear_i,
    input  logic              capture_i,
    input  logic              fire_i,
    input  logic              frame_ready_i,
    output logic              adopt_o,
    output logic              hit_o,
    output logic              inflight_o,
    output logic              frame_valid_o,
    output frame_t            frame_o
);

  localparam int unsigned DataBitsW = $bits(pend_cfg_i.data_bits);
  localparam int unsigned PatLenW = $bits(pend_cfg_i.pat_len);
  localparam logic [DataBitsW-1:0] DataBitsLow = DataBitsW'(DataBitsMin);
  localparam logic [DataBitsW-1:0] DataBitsHigh = DataBitsW'(DataBitsMax);
  localparam logic [PatLenW-1:0] PatLenHigh = PatLenW'(PatBytes);
  // The one parity code that ot_pkg leaves unnamed; it reads as none.
  localparam logic [1:0] ParityCodeUnused = 2'd3;
  // baud_inc is declared at the widest legal accumulator; this channel's
  // generator adds only the low ACC_W bits.
  localparam int unsigned BaudIncW = $bits(pend_cfg_i.baud_inc);
  localparam logic [BaudIncW-1:0] BaudIncUsed = {BaudIncW{1'b1}} >> (BaudIncW - ACC_W);

  // Out-of-range fields are mapped to legal values once, at adoption, so that
  // every unit behind the active copy sees legal settings only.
  function automatic ch_cfg_t clamp_cfg(input ch_cfg_t raw_cfg);
    ch_cfg_t legal_cfg;
    legal_cfg = raw_cfg;
    // Unused increment bits are cleared so that they never make two settings
    // differ, and a channel that would never see a tick cannot start a frame
    // it could not finish.
    legal_cfg.baud_inc = raw_cfg.baud_inc & BaudIncUsed;
    if (legal_cfg.baud_inc == '0) begin
      legal_cfg.enable = 1'b0;
    end
    if (raw_cfg.data_bits < DataBitsLow) begin
      legal_cfg.data_bits = DataBitsLow;
    end else if (raw_cfg.data_bits > DataBitsHigh) begin
      legal_cfg.data_bits = DataBitsHigh;
    end
    if (raw_cfg.parity == ParityCodeUnused) begin
      legal_cfg.parity = PAR_NONE;
    end
    if (raw_cfg.pat_len > PatLenHigh) begin
      legal_cfg.pat_len = PatLenHigh;
    end
    return legal_cfg;
  endfunction

  ch_cfg_t             active_cfg_q;
  ch_cfg_t             adopt_cfg;
  logic                cfg_same;
  logic                adopt;
  logic                adopt_change;

  logic                sync_line;
  logic                tick;
  // The tick generator's accumulator, read only by the 8x low-run measure.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ACC_W-1:0] phase;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                low_long;  // at 8x: the present low run of sync_line is long
  logic                filt_line;
  logic                rx_filt_set;  // the receiver sets the filter high
  logic                rx_idle;
  logic                rx_data_done;
  logic    [DataW-1:0] rx_data;
  logic                rx_strobe;
  logic                rx_par_err;
  logic                rx_framing;
  logic                rx_brk;
  logic                rx_done;
  logic                rx_done_good;
  logic                hit;
  logic                rx_hit;

  // ------------------------------------------------------- configuration
  // A change of settings waits for the receiver's idle point, so a frame in
  // progress finishes under the settings it started with. Pending settings
  // equal to the active ones are taken at once, in any receiver state: they
  // change nothing, so the receiver and the trigger history are left alone.
  // The compare is flop against flop through the clamp, a short path.
  assign adopt_cfg    = clamp_cfg(pend_cfg_i);
  assign cfg_same     = (adopt_cfg == active_cfg_q);
  assign adopt        = pend_i && (rx_idle || cfg_same);
  assign adopt_change = adopt && !cfg_same;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cfg_q <= ChCfgReset;
    end else if (adopt_change) begin
      active_cfg_q <= adopt_cfg;
    end
  end

  // --------------------------------------------------------- front end
  ot_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (rx_i),
      .q_o   (sync_line)
  );

  ot_tick_gen #(
      .ACC_W(ACC_W)
  ) u_tick_gen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .baud_inc_i(active_cfg_q.baud_inc[ACC_W-1:0]),
      .tick_o    (tick),
      .phase_o   (phase)
  );

  ot_glitch_filter u_glitch_filter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick_i(tick),
      .line_i(sync_line),
      .set_i (rx_filt_set),
      .line_o(filt_line)
  );

  // At 8x the receiver also starts a frame from a low run too long for a
  // pulse under two ticks that the filter has not passed (a start bit of
  // seven tick samples with a pulse on its middle three); at 16x a start bit
  // leaves the filter room for any such pulse.
  if (OVERSAMPLE == 8) begin : g_low_run
    ot_low_run #(
        .ACC_W(ACC_W)
    ) u_low_run (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .tick_i (tick),
        .phase_i(phase),
        .line_i (sync_line),
        .long_o (low_long)
    );
  end else begin : g_no_low_run
    assign low_long = 1'b0;
  end

  // ---------------------------------------------------------- receiver
  ot_uart_rx #(
      .OVERSAMPLE(OVERSAMPLE)
  ) u_uart_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (tick),
      .line_i       (filt_line),
      .sync_i       (sync_line),
      .ts_i         (ts_i),
      .ts_clear_i   (ts_clear_i),
      .cfg_i        (active_cfg_q),
      .hit_i        (rx_hit),
      .capture_i    (capture_i),
      .adopt_i      (adopt_change),
      .low_long_i   (low_long),
      .frame_ready_i(frame_ready_i),
      .filt_set_o   (rx_filt_set),
      .idle_o       (rx_idle),
      .inflight_o   (inflight_o),
      .data_done_o  (rx_data_done),
      .data_o       (rx_data),
      .strobe_o     (rx_strobe),
      .par_err_o    (rx_par_err),
      .framing_o    (rx_framing),
      .brk_o        (rx_brk),
      .done_o       (rx_done),
      .done_good_o  (rx_done_good),
      .frame_valid_o(frame_valid_o),
      .frame_o      (frame_o)
  );

  // ----------------------------------------------------------- trigger
  ot_trig_match u_trig_match (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (active_cfg_q),
      .clear_i    (adopt_change),
      .data_done_i(rx_data_done),
      .data_i     (rx_data),
      .strobe_i   (rx_strobe),
      .par_err_i  (rx_par_err),
      .framing_i  (rx_framing),
      .brk_i      (rx_brk),
      .done_i     (rx_done),
      .done_good_i(rx_done_good),
      .hit_o      (hit)
  );

  // The record's trigger flag marks a hit that fires trig_o; the controller
  // counts every event, so hit_o is the matcher's hit as it is.
  assign rx_hit  = hit && fire_i;
  assign adopt_o = adopt;
  assign hit_o   = hit;

`ifndef SYNTHESIS
  initial begin
    assert (ACC_W >= AccWMin && ACC_W <= AccWMax)
    else $fatal(1, "ot_channel: ACC_W must be 16..32");
  end

  // A change of settings happens only at an idle point, outside any frame.
  `OT_ASSERT(a_change_at_idle, adopt_change |-> rx_idle)
  `OT_ASSERT(a_change_outside_frame, adopt_change |-> !rx_strobe && !rx_done && !rx_data_done)
  `OT_ASSERT(a_adopt_loads, adopt_o |=> active_cfg_q == clamp_cfg($past(pend_cfg_i)))
  `OT_ASSERT(a_active_held, !adopt_change |=> $stable(active_cfg_q))
  // The active configuration moves only after an adoption at an idle point.
  `OT_ASSERT(a_active_moves_at_idle, !$stable(active_cfg_q) |-> $past(adopt_o && rx_idle))
  // A frame starts and ends under one set of settings: the copy never moves
  // at the end of a cycle with a frame in progress. (The receiver asserts
  // that a change starts no frame; at 8x the cycle after it can hold a
  // start straight to DATA, which is not an idle point.)
  `OT_ASSERT(a_frame_one_cfg, !rx_idle |=> $stable(active_cfg_q))
  // Unchanged settings leave the active copy alone.
  `OT_ASSERT(a_same_keeps_cfg, adopt_o && cfg_same |=> $stable(active_cfg_q))
  // A disabled channel is always at an idle point.
  `OT_ASSERT(a_disabled_idle, !active_cfg_q.enable |-> rx_idle)
  // The active copy holds legal values only; it is a fixed point of the clamp.
  `OT_ASSERT(a_active_baud_inc_used, (active_cfg_q.baud_inc & ~BaudIncUsed) == '0)
  `OT_ASSERT(a_active_enable_ticks, !active_cfg_q.enable || (active_cfg_q.baud_inc != '0))
  `OT_ASSERT(a_active_data_bits,
             active_cfg_q.data_bits >= DataBitsLow && active_cfg_q.data_bits <= DataBitsHigh)
  `OT_ASSERT(a_active_parity, active_cfg_q.parity != ParityCodeUnused)
  `OT_ASSERT(a_active_pat_len, active_cfg_q.pat_len <= PatLenHigh)
  `OT_ASSERT(a_active_clamped, active_cfg_q == clamp_cfg(active_cfg_q))
  `OT_ASSERT(a_hit_only_with_strobe, hit_o |-> rx_strobe)
  // The active copy changes only after a cycle in which the receiver was idle.
  `OT_ASSERT(a_active_change_at_idle, active_cfg_q != $past(active_cfg_q) |-> $past(rx_idle))
  // An adoption of unchanged settings never clears the trigger history: the
  // matcher's clear always comes with a change of the active copy.
  `OT_ASSERT(a_clear_only_on_change, adopt_change |=> !$stable(active_cfg_q))
`endif

endmodule
