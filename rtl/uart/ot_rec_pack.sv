// Record packer: round-robin arbiter over the channels' completed frames and
// a register stage that turns the granted frame into a 64-bit record with the
// synchronizer latency taken off its timestamp.
`include "ot_assert.svh"

module ot_rec_pack
  import ot_pkg::*;
  import ot_uart_pkg::*;
#(
    parameter int unsigned N_CH = NChDefault
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic      [N_CH-1:0] frame_valid_i,
    input  frame_t    [N_CH-1:0] frame_i,
    output logic      [N_CH-1:0] frame_ready_o,
    output logic                 push_o,
    output uart_rec_t            push_rec_o,
    output logic                 push_capt_o
);

  // A one-channel build still needs a one-bit index.
  localparam int unsigned IdxW = (N_CH > 1) ? $clog2(N_CH) : 1;
  localparam logic [IdxW-1:0] LastIdx = IdxW'(N_CH - 1);
  localparam logic [TsW-1:0] TsCorrection = TsW'(TsSyncLatency);

  // Channel with the highest priority in this cycle: the one after the last
  // granted channel, so that every requester waits at most N_CH-1 cycles.
  logic      [IdxW-1:0] prio_q;
  logic      [IdxW-1:0] prio_d;

  logic      [N_CH-1:0] grant;
  logic      [IdxW-1:0] grant_idx;
  logic                 grant_any;
  frame_t               grant_frame;
  uart_rec_t            rec_d;

  logic                 push_q;
  uart_rec_t            rec_q;
  // The frame's capture bit travels beside the record, not in it: the buffer
  // takes such a record in a flush after a disarm, and until it is pushed the
  // controller must count it as in flight.
  logic                 capt_q;

  // ------------------------------------------------------------ arbiter
  // Scan from the priority channel upwards, wrapping once; the first
  // requester wins. N_CH is at most 8, so the scan is a short priority chain.
  always_comb begin
    logic [IdxW-1:0] cand_idx;
    grant     = '0;
    grant_idx = '0;
    grant_any = 1'b0;
    cand_idx  = prio_q;
    for (int k = 0; k < N_CH; k++) begin
      if (!grant_any && frame_valid_i[cand_idx]) begin
        grant_any       = 1'b1;
        grant_idx       = cand_idx;
        grant[cand_idx] = 1'b1;
      end
      cand_idx = (cand_idx == LastIdx) ? '0 : cand_idx + 1'b1;
    end
  end

  assign frame_ready_o = grant;

  always_comb begin
    prio_d = prio_q;
    if (grant_any) begin
      prio_d = (grant_idx == LastIdx) ? '0 : grant_idx + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= '0;
    end else begin
      prio_q <= prio_d;
    end
  end

  // ------------------------------------------------------------- record
  assign grant_frame = frame_i[grant_idx];

  always_comb begin
    rec_d             = '0;
    // Names the cycle in which rx_i was first sampled low. Frames whose
    // start edge precedes the arm never get here, so this never wraps below
    // zero; it wraps modulo 2^40 with the counter (about six hours).
    rec_d.ts          = grant_frame.ts - TsCorrection;
    rec_d.data        = grant_frame.data;
    rec_d.channel     = ChW'(grant_idx);
    rec_d.parity_err  = grant_frame.parity_err;
    rec_d.framing_err = grant_frame.framing_err;
    rec_d.brk         = grant_frame.brk;
    rec_d.trigger     = grant_frame.trigger;
    rec_d.gap         = grant_frame.gap;
    // lost, lost_count and reserved stay 0: the ring fills in the loss
    // fields when it writes the record.
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      rec_q  <= '0;
      capt_q <= 1'b0;
    end else begin
      push_q <= grant_any;
      capt_q <= grant_any && grant_frame.capt;
      if (grant_any) begin
        rec_q <= rec_d;
      end
    end
  end

  assign push_o      = push_q;
  assign push_rec_o  = rec_q;
  assign push_capt_o = capt_q;

`ifndef SYNTHESIS
  // Cycles each channel's current request has waited without a grant.
  localparam logic [IdxW:0] WaitLimit = (IdxW + 1)'(N_CH);
  logic [N_CH-1:0][IdxW:0] wait_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cnt_q <= '0;
    end else begin
      for (int c = 0; c < N_CH; c++) begin
        if (frame_valid_i[c] && !frame_ready_o[c]) begin
          wait_cnt_q[c] <= wait_cnt_q[c] + 1'b1;
        end else begin
          wait_cnt_q[c] <= '0;
        end
      end
    end
  end

  initial begin
    assert (N_CH >= 1 && N_CH <= (1 << ChW))
    else $fatal(1, "ot_rec_pack: N_CH must be 1..8");
  end

  `OT_ASSERT(a_one_grant, $onehot0(frame_ready_o))
  `OT_ASSERT(a_grant_to_requester, (frame_ready_o & ~frame_valid_i) == '0)
  `OT_ASSERT(a_grant_when_requested, (|frame_valid_i) == (|frame_ready_o))
  `OT_ASSERT(a_push_after_grant, $past(rst_ni) |-> (push_o == $past(|frame_ready_o)))
  // A receiver may withdraw a waiting frame when the time base restarts at
  // an arm, so valid-held-until-ready is asserted in the receiver, which
  // sees that restart, not here.

  for (genvar c = 0; c < N_CH; c++) begin : g_service
    // A request is granted in one of its first N_CH cycles: a cycle still
    // waiting is at most the (N_CH-1)-th.
    `OT_ASSERT(a_served_in_n_ch,
               (frame_valid_i[c] && !frame_ready_o[c]) |-> (wait_cnt_q[c] + 1'b1 < WaitLimit))
  end
`endif

endmodule
