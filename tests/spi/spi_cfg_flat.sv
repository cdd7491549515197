// The SPI harnesses' flat bus-configuration vector, fields by name, so the
// benches do not depend on the packed order of os_bus_cfg_t. LSB first:
// enable 0, mode 2:1, cs_pol 3, lsb_first 4, width 9:5, filter_len 13:10,
// rec_lines 15:14, pat_len 18:16, then pat_mosi, mask_mosi, pat_miso,
// mask_miso (4 x 16 each, word 0 lowest), trig_partial_en 275, trig_word_n 283:276.
package spi_cfg_flat;

  localparam int unsigned BusFlatW = 284;
  localparam int unsigned PatLsb = 19;
  localparam int unsigned WordBits = 16;
  localparam int unsigned ArrayBits = 4 * WordBits;

  function automatic os_pkg::os_bus_cfg_t unpack(input logic [BusFlatW-1:0] flat);
    os_pkg::os_bus_cfg_t bus;
    bus            = '0;
    bus.enable     = flat[0];
    bus.mode       = flat[2:1];
    bus.cs_pol     = flat[3];
    bus.lsb_first  = flat[4];
    bus.width      = flat[9:5];
    bus.filter_len = flat[13:10];
    bus.rec_lines  = os_pkg::rec_lines_e'(flat[15:14]);
    bus.pat_len    = flat[18:16];
    for (int i = 0; i < 4; i++) begin
      bus.pat_mosi[i]  = flat[PatLsb+i*WordBits+:WordBits];
      bus.mask_mosi[i] = flat[PatLsb+ArrayBits+i*WordBits+:WordBits];
      bus.pat_miso[i]  = flat[PatLsb+2*ArrayBits+i*WordBits+:WordBits];
      bus.mask_miso[i] = flat[PatLsb+3*ArrayBits+i*WordBits+:WordBits];
    end
    bus.trig_partial_en = flat[PatLsb+4*ArrayBits];
    bus.trig_word_n     = flat[PatLsb+4*ArrayBits+1+:8];
    return bus;
  endfunction

  function automatic logic [BusFlatW-1:0] pack(input os_pkg::os_bus_cfg_t bus);
    logic [BusFlatW-1:0] flat;
    flat        = '0;
    flat[0]     = bus.enable;
    flat[2:1]   = bus.mode;
    flat[3]     = bus.cs_pol;
    flat[4]     = bus.lsb_first;
    flat[9:5]   = bus.width;
    flat[13:10] = bus.filter_len;
    flat[15:14] = bus.rec_lines;
    flat[18:16] = bus.pat_len;
    for (int i = 0; i < 4; i++) begin
      flat[PatLsb+i*WordBits+:WordBits]             = bus.pat_mosi[i];
      flat[PatLsb+ArrayBits+i*WordBits+:WordBits]   = bus.mask_mosi[i];
      flat[PatLsb+2*ArrayBits+i*WordBits+:WordBits] = bus.pat_miso[i];
      flat[PatLsb+3*ArrayBits+i*WordBits+:WordBits] = bus.mask_miso[i];
    end
    flat[PatLsb+4*ArrayBits]      = bus.trig_partial_en;
    flat[PatLsb+4*ArrayBits+1+:8] = bus.trig_word_n;
    return flat;
  endfunction

endpackage
