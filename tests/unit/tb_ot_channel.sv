// Test harness: one ot_channel with every port brought out, plus a 40-bit
// free-running counter on ts_i. The counter resets to 0 and counts every clock,
// so in cycle k (the period after the k-th rising edge since reset release)
// ts_o and ts_i hold k + 1, modulo 2^40. ts_clear_i goes to the channel only,
// driven by the test in every cycle of its window (three cycles per arm, as
// the controller's ts_clear_o): the counter keeps counting, so records still
// show their start edge's cycle. capture_i and fire_i stand in for the
// controller's capture and fire signals.
module tb_ot_channel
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
    input  logic              ts_clear_i,
    input  logic              capture_i,
    input  logic              fire_i,
    input  logic              frame_ready_i,
    output logic              adopt_o,
    output logic              hit_o,
    output logic              inflight_o,
    output logic              frame_valid_o,
    output frame_t            frame_o,
    output logic    [TsW-1:0] ts_o
);

  logic [TsW-1:0] ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_q <= '0;
    end else begin
      ts_q <= ts_q + 1'b1;
    end
  end

  assign ts_o = ts_q;

  ot_channel #(
      .OVERSAMPLE(OVERSAMPLE),
      .ACC_W(ACC_W)
  ) u_channel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rx_i(rx_i),
      .pend_cfg_i(pend_cfg_i),
      .pend_i(pend_i),
      .ts_i(ts_q),
      .ts_clear_i(ts_clear_i),
      .capture_i(capture_i),
      .fire_i(fire_i),
      .frame_ready_i(frame_ready_i),
      .adopt_o(adopt_o),
      .hit_o(hit_o),
      .inflight_o(inflight_o),
      .frame_valid_o(frame_valid_o),
      .frame_o(frame_o)
  );

endmodule
