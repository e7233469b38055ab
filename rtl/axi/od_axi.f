// AXI4 slave into the TCMs, in dependency order (needs rtl/pkg and rtl/common first).
rtl/axi/od_axi_burst.sv
rtl/axi/od_axi_burst_check.sv
rtl/axi/od_tcm_port_arb.sv
rtl/axi/od_axi_slave_rd.sv
rtl/axi/od_axi_slave_wr.sv
rtl/axi/od_axi_slave.sv
