// Unit test of the AXI slave: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/axi_slave.
rtl/pkg/od_pkg.sv
rtl/pkg/od_bus_pkg.sv
-f rtl/common/od_common.f
-f rtl/tcm/od_tcm.f
-f rtl/axi/od_axi.f
rtl/debug/od_debug_mem.sv
dv/unit/axi_slave/od_axi_slave_tb_pkg.sv
dv/unit/axi_slave/od_axi_slave_tb_core.sv
dv/unit/axi_slave/od_axi_slave_tb_dbg.sv
dv/unit/axi_slave/od_axi_slave_tb_master.sv
dv/unit/axi_slave/od_axi_slave_tb.sv
