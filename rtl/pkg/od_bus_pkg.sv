// od_bus_pkg: the default bus structs of the Omaha-DSP core complex ports.
//
// Built with the macros of od_typedef.svh from the widths in od_pkg: the AXI4 master port
// (64-bit data, AXI_MST_ID_W ID bits), the AXI4 slave port (64-bit data, AXI_SLV_ID_W ID bits)
// and the APB debug port (32-bit data). An integrator may pass other structs of the same
// field names as od_top's type parameters. No logic; no latency.
`include "od_typedef.svh"

package od_bus_pkg;

  typedef logic [od_pkg::AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [od_pkg::AXI_DATA_W-1:0] axi_data_t;
  typedef logic [od_pkg::AXI_STRB_W-1:0] axi_strb_t;
  typedef logic [od_pkg::AXI_USER_W-1:0] axi_user_t;
  typedef logic [od_pkg::AXI_MST_ID_W-1:0] axi_mst_id_t;
  typedef logic [od_pkg::AXI_SLV_ID_W-1:0] axi_slv_id_t;
  typedef logic [od_pkg::APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [od_pkg::APB_DATA_W-1:0] apb_data_t;
  typedef logic [od_pkg::APB_DATA_W/8-1:0] apb_strb_t;

  `OD_AXI_TYPEDEF_ALL(od_axi_mst, axi_addr_t, axi_mst_id_t, axi_data_t, axi_strb_t, axi_user_t)
  `OD_AXI_TYPEDEF_ALL(od_axi_slv, axi_addr_t, axi_slv_id_t, axi_data_t, axi_strb_t, axi_user_t)
  `OD_APB_TYPEDEF_ALL(od_apb, apb_addr_t, apb_data_t, apb_strb_t)

endpackage
