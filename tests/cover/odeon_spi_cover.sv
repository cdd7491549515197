// Test-plan cover points of odeon_spi as a whole, observed on its ports, its
// synchronized and conditioned clock line, its filters' holds, the
// decoder's idle point, the adoption strobes and its arm strobe; bound into
// odeon_spi in a coverage build.
module odeon_spi_cover
  import ot_pkg::*;
  import os_pkg::*;
#(
    parameter int unsigned PRE_DEPTH = PreDepthDefault,
    parameter type cfg_t = os_pkg::os_cfg_t,
    parameter type axi_req_t = ot_pkg::axi_req_t,
    parameter type axi_rsp_t = ot_pkg::axi_rsp_t
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input cfg_t                      cfg_i,
    input logic                      cfg_apply_i,
    input logic                      arm_i,
    input logic                      trig_o,
    input axi_req_t                  axi_req_o,
    input axi_rsp_t                  axi_rsp_i,
    input logic                      ovf_o,
    input logic                      bus_err_o,
    input logic                      busy_o,
    input logic                      done_o,
    input logic                      trig_addr_valid_o,
    input logic                      sclk_sync,          // the synchronized clock line
    input logic                      sclk_cond,          // the conditioned clock line
    input logic     [FilterLenW-1:0] filter_len,         // of the active bus copy
    input logic                      pend,               // an apply awaits adoption
    input logic                      change,             // the active bus copy loads
    input logic                      dec_idle,           // the decoder's idle point
    input logic                      cs_holds,           // chip select's filter holds a change
    input logic                      any_holds,          // a filter holds a change
    input logic                      arm_start           // an arm takes effect
);

  localparam int unsigned OutW = 3;

  glb_cfg_t                  pend_glb_q;  // the global part of the latest apply
  logic     [FilterLenW-1:0] pend_len_q;  // filter_len of the latest apply
  glb_cfg_t                  arm_glb_q;  // the global part taken at the last arm
  logic                      cond_prev_q;
  logic                      trig_prev_q;
  logic                      done_prev_q;
  logic                      addr_valid_prev_q;
  logic                      ovf_prev_q;
  logic                      busy_prev_q;
  logic     [      OutW-1:0] outstanding_q;  // bursts addressed and not yet answered
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;
  logic                      trig_rise;
  os_rec_t                   w_rec;  // the record of the W beat

  assign aw_fire   = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire    = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire    = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign trig_rise = trig_o && !trig_prev_q;
  assign w_rec     = os_rec_t'(axi_req_o.w.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_glb_q        <= GlbCfgReset;
      pend_len_q        <= '0;
      arm_glb_q         <= GlbCfgReset;
      cond_prev_q       <= 1'b1;
      trig_prev_q       <= 1'b0;
      done_prev_q       <= 1'b0;
      addr_valid_prev_q <= 1'b0;
      ovf_prev_q        <= 1'b0;
      busy_prev_q       <= 1'b0;
      outstanding_q     <= '0;
    end else begin
      if (cfg_apply_i) begin
        pend_glb_q <= cfg_i.glb;
        pend_len_q <= cfg_i.bus.filter_len;
      end
      if (arm_start) begin
        arm_glb_q <= pend_glb_q;
      end
      cond_prev_q       <= sclk_cond;
      trig_prev_q       <= trig_o;
      done_prev_q       <= done_o;
      addr_valid_prev_q <= trig_addr_valid_o;
      ovf_prev_q        <= ovf_o;
      busy_prev_q       <= busy_o;
      outstanding_q     <= outstanding_q + OutW'(aw_fire) - OutW'(b_fire);
    end
  end

  // A one-sample pulse on the synchronized clock removed by a filter of 2
  // or more; at length 0 such a pulse reaches the decoder.
  logic filtered;
  assign filtered = filter_len >= FilterLenW'(2);
  if (1) begin : g_removed
    cp_sclk_glitch_filtered :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (filtered && sclk_sync == sclk_cond)
                    ##1 (filtered && sclk_sync != sclk_cond && sclk_cond == cond_prev_q)
                    ##1 (filtered && sclk_sync == sclk_cond && sclk_cond == cond_prev_q));
  end
  if (1) begin : g_passed_at_0
    cp_sclk_glitch_filtered :
    cover property (@(posedge clk_i) disable iff (!rst_ni) (filter_len == '0
                    && sclk_cond != cond_prev_q) ##1 (filter_len == '0 && sclk_cond != cond_prev_q));
  end

  // A pending filter_len change at the decoder's idle point waits while a
  // filter holds a line change: adopted in the first cycle in which none
  // holds one, or, with the chip-select assertion inside its filter, held
  // into the transfer that assertion starts (adopted after its release).
  logic len_held;
  assign len_held = pend && pend_len_q != filter_len && dec_idle && any_holds;
  if (1) begin : g_held_then_adopted
    cp_cfg_hold_filter :
    cover property (@(posedge clk_i) disable iff (!rst_ni) len_held ##1 change);
  end
  if (1) begin : g_held_into_transfer
    cp_cfg_hold_filter :
    cover property (@(posedge clk_i) disable iff (!rst_ni) len_held && cs_holds ##1 !dec_idle);
  end

  // The capture path through odeon_spi: the count ends the capture, the
  // trigger address is reported, a flush after a disarm ends without done,
  // the n-th trigger event fires, and records are kept before the trigger
  // at a depth below the buffer's.
  if (1) begin : g_done
    cp_capture_path :
    cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && !done_prev_q);
  end
  if (1) begin : g_trig_addr
    cp_capture_path :
    cover property (@(posedge clk_i) disable iff (!rst_ni) trig_addr_valid_o && !addr_valid_prev_q);
  end
  if (1) begin : g_disarm_flush
    cp_capture_path :
    cover property (@(posedge clk_i) disable iff (!rst_ni) !arm_i && busy_prev_q && !busy_o
                    && !done_o && !bus_err_o);
  end
  if (1) begin : g_trig_count
    cp_capture_path :
    cover property (@(posedge clk_i) disable iff (!rst_ni) trig_rise
                    && arm_glb_q.trig_count >= TrigCountW'(2));
  end
  if (1) begin : g_pre_depth
    cp_capture_path :
    cover property (@(posedge clk_i) disable iff (!rst_ni) trig_rise && arm_glb_q.pre_depth != '0
                    && 32'(arm_glb_q.pre_depth) < PRE_DEPTH);
  end

  // Records dropped for a full buffer: ovf_o, and the next SPI record
  // written carries lost, and lost_count at its limit.
  if (1) begin : g_ovf
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) ovf_o && !ovf_prev_q);
  end
  if (1) begin : g_lost
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_rec.lost);
  end
  if (1) begin : g_lost_count_max
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) w_fire && w_rec.lost_count == '1);
  end

  // SLVERR and DECERR set bus_err_o; no burst is addressed after it.
  if (1) begin : g_slverr
    cp_axi_err_halt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire
                    && axi_rsp_i.b_resp == AxiRespSlverr ##1 bus_err_o);
  end
  if (1) begin : g_decerr
    cp_axi_err_halt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire
                    && axi_rsp_i.b_resp == AxiRespDecerr ##1 bus_err_o);
  end

  if (1) begin : g_in_burst
    cp_reset_in_operation :
    cover property (@(negedge rst_ni) $time > 0 && outstanding_q != '0);
  end

endmodule

bind odeon_spi odeon_spi_cover #(
    .PRE_DEPTH(PRE_DEPTH),
    .cfg_t    (cfg_t),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
) u_cover (
    .*,
    .sclk_sync (line_sync[LineSclk]),
    .sclk_cond (line_cond[LineSclk]),
    .filter_len(bus_cfg.filter_len),
    .cs_holds  (line_holds[LineCs]),
    .any_holds (|line_holds),
    .arm_start (arm_start)
);
