// od_top_sensor_hub: the core complex in its sensor-hub configuration.
//
// od_top with Cfg = od_pkg::OD_CFG_SENSOR_HUB (8 KB ITCM, 4 KB X and Y DTCM, 8-line 2-way
// loop buffer, 8-entry BTB, 64-entry bimodal table, 2-entry return stack, 16 interrupt
// sources, 2-deep shadow stack, 4 PMP regions, two breakpoints, one watchpoint, two
// outstanding AXI transactions per direction) and the default bus structs. Same ports, clocks,
// latencies and handshakes as od_top; this module only fixes the configuration, so that tools
// that cannot override a struct parameter (synthesis, lint of a configuration) get a top level.
module od_top_sensor_hub
  import od_pkg::*;
(
  // core and AXI clock domain
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // debug clock domain
  input  logic                          dbg_clk_i,
  input  logic                          dbg_rst_ni,
  // boot
  input  logic [31:0]                   boot_addr_i,
  input  logic                          fetch_enable_i,
  // AXI4 master
  output od_bus_pkg::od_axi_mst_req_t   axi_mst_req_o,
  input  od_bus_pkg::od_axi_mst_resp_t  axi_mst_resp_i,
  // AXI4 slave
  input  od_bus_pkg::od_axi_slv_req_t   axi_slv_req_i,
  output od_bus_pkg::od_axi_slv_resp_t  axi_slv_resp_o,
  // APB debug slave, dbg_clk_i domain
  input  od_bus_pkg::od_apb_req_t       apb_req_i,
  output od_bus_pkg::od_apb_resp_t      apb_resp_o,
  // interrupt sources
  input  logic [OD_CFG_SENSOR_HUB.irq_sources-1:0] irq_i,
  // status
  output logic                          core_halted_o,
  output logic                          core_sleeping_o,
  output logic                          bus_error_o,
  // retirement
  output od_rvfi_t                      rvfi_o [NUM_SLOTS]
);

  od_top #(
    .Cfg(OD_CFG_SENSOR_HUB)
  ) u_top (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .dbg_clk_i       (dbg_clk_i),
    .dbg_rst_ni      (dbg_rst_ni),
    .boot_addr_i     (boot_addr_i),
    .fetch_enable_i  (fetch_enable_i),
    .axi_mst_req_o   (axi_mst_req_o),
    .axi_mst_resp_i  (axi_mst_resp_i),
    .axi_slv_req_i   (axi_slv_req_i),
    .axi_slv_resp_o  (axi_slv_resp_o),
    .apb_req_i       (apb_req_i),
    .apb_resp_o      (apb_resp_o),
    .irq_i           (irq_i),
    .core_halted_o   (core_halted_o),
    .core_sleeping_o (core_sleeping_o),
    .bus_error_o     (bus_error_o),
    .rvfi_o          (rvfi_o)
  );

endmodule
