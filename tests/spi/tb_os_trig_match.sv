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

  os_pkg::os_bus_cfg_t cfg;

  assign cfg = spi_cfg_flat::unpack(bus_cfg_i);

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
