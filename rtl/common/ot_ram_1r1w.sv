// Flop-array RAM with one write port and one registered read port. Kept
// behind this wrapper so that a register-file macro can replace it.
`include "ot_assert.svh"

module ot_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // The array is data, not control state: it has no reset, and nothing reads
  // an entry before writing it.
  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read-during-write to the same address returns the old entry, as a
  // register-file macro does.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (1 << ADDR_W) == DEPTH)
    else $fatal(1, "ot_ram_1r1w: DEPTH must be a power of two");
  end

  `OT_ASSERT(a_wr_addr_known, wr_en_i |-> !$isunknown(wr_addr_i))
  `OT_ASSERT(a_rd_addr_known, rd_en_i |-> !$isunknown(rd_addr_i))
`endif

endmodule
