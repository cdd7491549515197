// Unit harness for os_trig_match: builds the bus configuration from a flat
// field vector (fields by name, the layout of the top-level harness), so the
// test does not depend on the packed order of os_bus_cfg_t.
module tb_os_trig_match #(
    parameter int unsigned BusFlatW = 284
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [BusFlatW-1:0] bus_cfg_i,
    input  logic                clear_i,
    input  logic                full_i,
    input  logic                partial_i,
    input  logic                stale_i,
    input  logic [         7:0] wnum_i,
    input  logic [         3:0] mosi_match_i,
    input  logic [         3:0] miso_match_i,
    input  logic                fire_i,
    output logic                hit_o,
    output logic                trigger_o
);

  localparam int unsigned PatLsb = 19;
  localparam int unsigned WordBits = 16;
  localparam int unsigned ArrayBits = 4 * WordBits;

  os_pkg::os_bus_cfg_t cfg;

  // Flat layout, LSB first: enable 0, mode 2:1, cs_pol 3, lsb_first 4,
  // width 9:5, filter_len 13:10, rec_lines 15:14, pat_len 18:16, then
  // pat_mosi, mask_mosi, pat_miso, mask_miso (4 x 16 each, word 0 lowest),
  // trig_partial_en 275, trig_word_n 283:276.
  always_comb begin
    cfg            = '0;
    cfg.enable     = bus_cfg_i[0];
    cfg.mode       = bus_cfg_i[2:1];
    cfg.cs_pol     = bus_cfg_i[3];
    cfg.lsb_first  = bus_cfg_i[4];
    cfg.width      = bus_cfg_i[9:5];
    cfg.filter_len = bus_cfg_i[13:10];
    cfg.rec_lines  = os_pkg::rec_lines_e'(bus_cfg_i[15:14]);
    cfg.pat_len    = bus_cfg_i[18:16];
    for (int i = 0; i < 4; i++) begin
      cfg.pat_mosi[i]  = bus_cfg_i[PatLsb+i*WordBits+:WordBits];
      cfg.mask_mosi[i] = bus_cfg_i[PatLsb+ArrayBits+i*WordBits+:WordBits];
      cfg.pat_miso[i]  = bus_cfg_i[PatLsb+2*ArrayBits+i*WordBits+:WordBits];
      cfg.mask_miso[i] = bus_cfg_i[PatLsb+3*ArrayBits+i*WordBits+:WordBits];
    end
    cfg.trig_partial_en = bus_cfg_i[PatLsb+4*ArrayBits];
    cfg.trig_word_n     = bus_cfg_i[PatLsb+4*ArrayBits+1+:8];
  end

  os_trig_match u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .clear_i     (clear_i),
      .full_i      (full_i),
      .partial_i   (partial_i),
      .stale_i     (stale_i),
      .wnum_i      (wnum_i),
      .mosi_match_i(mosi_match_i),
      .miso_match_i(miso_match_i),
      .fire_i      (fire_i),
      .hit_o       (hit_o),
      .trigger_o   (trigger_o)
  );

endmodule
