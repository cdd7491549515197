// Test-plan cover points of the capture buffer, observed on its own signals;
// bound into every ot_rec_ring of a coverage build.
module ot_rec_ring_cover
  import ot_pkg::*;
#(
    parameter int unsigned PTR_W = 7
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic             push_capt_i,
    input logic             flush_capt_i,
    input logic             stored_o,
    input logic             stored_trig_o,
    input logic             store_i,
    input logic             pretrig_i,
    input logic [PTR_W-1:0] pre_depth,
    input logic             discard_oldest,
    input logic             wr_en,
    input logic             drop,
    input rec_t             wr_rec,
    input logic             ovf_o,
    input logic [PTR_W-1:0] held,
    input logic [PTR_W-1:0] wp_q,
    input logic [PTR_W-1:0] cp_q
);

  localparam logic [LostCountW-1:0] LostCountMax = '1;

  // Retention: nothing kept at 0; the oldest discarded at 1 and at 32.
  if (1) begin : g_depth0
    cp_ring_pre_depth_0_1_32 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && store_i && pretrig_i
                    && pre_depth == '0);
  end
  if (1) begin : g_depth1
    cp_ring_pre_depth_0_1_32 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) discard_oldest && 32'(pre_depth) == 1);
  end
  if (1) begin : g_depth32
    cp_ring_pre_depth_0_1_32 :
    cover property (@(posedge clk_i) disable iff (!rst_ni) discard_oldest && 32'(pre_depth) == 32);
  end
  if (1) begin : g_drop
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) drop ##1 ovf_o);
  end
  if (1) begin : g_lost
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) wr_en && wr_rec.lost);
  end
  if (1) begin : g_lost_count_max
    cp_ring_full_drop :
    cover property (@(posedge clk_i) disable iff (!rst_ni) wr_en && wr_rec.lost_count == LostCountMax);
  end
  // In the first cycle after the trigger the held entries run across the end
  // of the array (the wrap bits of the write and commit pointers differ).
  cp_ring_wrap_at_trigger :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pretrig_i ##1 (!pretrig_i && store_i
                  && held != '0 && wp_q[PTR_W-1] != cp_q[PTR_W-1]));
  // In a flush after a disarm only captured frames are taken, written or
  // dropped; a push of a frame that was not captured is not.
  logic flush_push;
  assign flush_push = push_i && flush_capt_i && !store_i;
  if (1) begin : g_flush_written
    cp_ring_flush_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) flush_push && push_capt_i && stored_o);
  end
  if (1) begin : g_flush_trig
    cp_ring_flush_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) flush_push && stored_trig_o);
  end
  if (1) begin : g_flush_dropped
    cp_ring_flush_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) flush_push && push_capt_i && drop);
  end
  if (1) begin : g_flush_refused
    cp_ring_flush_capt :
    cover property (@(posedge clk_i) disable iff (!rst_ni) flush_push && !push_capt_i);
  end

endmodule

bind ot_rec_ring ot_rec_ring_cover #(.PTR_W(PTR_W)) u_cover (.*);
