// SPI record packer: holds the last decoded word and pushes one 64-bit
// record per recorded line, MOSI before MISO, in the cycles after the word
// is done. Only the word's first record carries its trigger bit.
`include "ot_assert.svh"

module os_rec_pack
  import os_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       word_valid_i,
    input  os_word_t   word_i,
    input  logic       capture_i,
    input  rec_lines_e rec_lines_i,
    output logic       push_o,
    output os_rec_t    push_rec_o,
    output logic       push_capt_o,
    output logic       inflight_o
);

  // Records still to push for the held word, bit 0 MOSI, bit 1 MISO.
  localparam int unsigned TodoMosi = 0;
  localparam int unsigned TodoMiso = 1;

  os_word_t       word_q;
  logic           capt_q;
  logic     [1:0] todo_q;
  logic     [1:0] todo_d;
  logic           first_q;
  logic           first_d;
  logic     [1:0] todo_load;
  logic           push;
  logic           push_miso;
  os_rec_t        rec;

  always_comb begin
    case (rec_lines_i)
      REC_MOSI: todo_load = 2'b01;
      REC_MISO: todo_load = 2'b10;
      default:  todo_load = 2'b11;
    endcase
  end

  assign push      = todo_q != '0;
  // MOSI goes first; MISO is pushed once MOSI is done or not recorded.
  assign push_miso = !todo_q[TodoMosi];

  always_comb begin
    todo_d  = todo_q;
    first_d = first_q;
    if (word_valid_i) begin
      todo_d  = todo_load;
      first_d = 1'b1;
    end else if (push) begin
      todo_d[push_miso?TodoMiso : TodoMosi] = 1'b0;
      first_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q  <= '0;
      first_q <= 1'b0;
      capt_q  <= 1'b0;
      word_q  <= '0;
    end else begin
      todo_q  <= todo_d;
      first_q <= first_d;
      if (word_valid_i) begin
        capt_q <= capture_i;
        word_q <= word_i;
      end
    end
  end

  always_comb begin
    rec         = '0;
    rec.ts      = word_q.ts[RecTsW-1:0];
    rec.data    = push_miso ? word_q.miso : word_q.mosi;
    rec.count   = word_q.count;
    rec.trigger = word_q.trigger && first_q;
    rec.line    = push_miso ? LINE_MISO : LINE_MOSI;
    rec.partial = word_q.partial;
    rec.sof     = word_q.sof;
    rec.stray   = word_q.stray;
    // lost and lost_count stay 0: the buffer fills them in when it writes.
  end

  assign push_o      = push;
  assign push_rec_o  = rec;
  assign push_capt_o = push && capt_q;
  assign inflight_o  = capt_q && push;

`ifndef SYNTHESIS
  // A new word arrives only once the previous word's records are pushed or
  // in their last push cycle, so no record is ever overwritten.
  `OT_ASSERT(a_no_overrun, word_valid_i |-> (todo_q != 2'b11))
  `OT_ASSERT(a_todo_legal, todo_q != 2'b11 || first_q)
  `OT_ASSERT(a_trigger_first_only, (push_o && !first_q) |-> !push_rec_o.trigger)
  `OT_ASSERT(a_capt_with_push, push_capt_o |-> push_o)
  `OT_ASSERT(a_no_loss_fields, push_o |-> (!push_rec_o.lost && (push_rec_o.lost_count == '0)))
  `OT_ASSERT(a_partial_short, push_o && push_rec_o.partial |-> !(&push_rec_o.count))
  `OT_ASSERT(a_stray_with_sof, push_o && push_rec_o.stray |-> push_rec_o.sof)
`endif

endmodule
