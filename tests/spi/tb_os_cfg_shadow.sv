// Unit harness for os_cfg_shadow: the bus part in and out as flat field
// vectors (fields by name, the layout of the top-level harness), the global
// part as the packed ot_pkg::glb_cfg_t.
module tb_os_cfg_shadow #(
    parameter int unsigned BusFlatW = 284,
    parameter int unsigned GlbW = $bits(ot_pkg::glb_cfg_t)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [BusFlatW-1:0] bus_cfg_i,
    input  logic [    GlbW-1:0] glb_cfg_i,
    input  logic                apply_i,
    input  logic                idle_i,
    output logic                pend_o,
    output logic                adopt_o,
    output logic                change_o,
    output logic [BusFlatW-1:0] bus_cfg_o,
    output logic [    GlbW-1:0] glb_cfg_o
);

  localparam int unsigned PatLsb = 19;
  localparam int unsigned WordBits = 16;
  localparam int unsigned ArrayBits = 4 * WordBits;

  os_pkg::os_cfg_t     cfg;
  os_pkg::os_bus_cfg_t bus;

  // Flat layout, LSB first: enable 0, mode 2:1, cs_pol 3, lsb_first 4,
  // width 9:5, filter_len 13:10, rec_lines 15:14, pat_len 18:16, then
  // pat_mosi, mask_mosi, pat_miso, mask_miso (4 x 16 each, word 0 lowest),
  // trig_partial_en 275, trig_word_n 283:276.
  always_comb begin
    cfg                = '0;
    cfg.bus.enable     = bus_cfg_i[0];
    cfg.bus.mode       = bus_cfg_i[2:1];
    cfg.bus.cs_pol     = bus_cfg_i[3];
    cfg.bus.lsb_first  = bus_cfg_i[4];
    cfg.bus.width      = bus_cfg_i[9:5];
    cfg.bus.filter_len = bus_cfg_i[13:10];
    cfg.bus.rec_lines  = os_pkg::rec_lines_e'(bus_cfg_i[15:14]);
    cfg.bus.pat_len    = bus_cfg_i[18:16];
    for (int i = 0; i < 4; i++) begin
      cfg.bus.pat_mosi[i]  = bus_cfg_i[PatLsb+i*WordBits+:WordBits];
      cfg.bus.mask_mosi[i] = bus_cfg_i[PatLsb+ArrayBits+i*WordBits+:WordBits];
      cfg.bus.pat_miso[i]  = bus_cfg_i[PatLsb+2*ArrayBits+i*WordBits+:WordBits];
      cfg.bus.mask_miso[i] = bus_cfg_i[PatLsb+3*ArrayBits+i*WordBits+:WordBits];
    end
    cfg.bus.trig_partial_en = bus_cfg_i[PatLsb+4*ArrayBits];
    cfg.bus.trig_word_n     = bus_cfg_i[PatLsb+4*ArrayBits+1+:8];
    cfg.glb                 = glb_cfg_i;
  end

  always_comb begin
    bus_cfg_o        = '0;
    bus_cfg_o[0]     = bus.enable;
    bus_cfg_o[2:1]   = bus.mode;
    bus_cfg_o[3]     = bus.cs_pol;
    bus_cfg_o[4]     = bus.lsb_first;
    bus_cfg_o[9:5]   = bus.width;
    bus_cfg_o[13:10] = bus.filter_len;
    bus_cfg_o[15:14] = bus.rec_lines;
    bus_cfg_o[18:16] = bus.pat_len;
    for (int i = 0; i < 4; i++) begin
      bus_cfg_o[PatLsb+i*WordBits+:WordBits]             = bus.pat_mosi[i];
      bus_cfg_o[PatLsb+ArrayBits+i*WordBits+:WordBits]   = bus.mask_mosi[i];
      bus_cfg_o[PatLsb+2*ArrayBits+i*WordBits+:WordBits] = bus.pat_miso[i];
      bus_cfg_o[PatLsb+3*ArrayBits+i*WordBits+:WordBits] = bus.mask_miso[i];
    end
    bus_cfg_o[PatLsb+4*ArrayBits]      = bus.trig_partial_en;
    bus_cfg_o[PatLsb+4*ArrayBits+1+:8] = bus.trig_word_n;
  end

  os_cfg_shadow #(
      .cfg_t(os_pkg::os_cfg_t)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg_i    (cfg),
      .apply_i  (apply_i),
      .idle_i   (idle_i),
      .pend_o   (pend_o),
      .adopt_o  (adopt_o),
      .change_o (change_o),
      .bus_cfg_o(bus),
      .glb_cfg_o(glb_cfg_o)
  );

endmodule
