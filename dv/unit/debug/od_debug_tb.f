// Unit test of the debug unit: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/debug.
rtl/pkg/od_pkg.sv
rtl/pkg/od_bus_pkg.sv
-f rtl/common/od_common.f
rtl/axi/od_tcm_port_arb.sv
-f rtl/debug/od_debug.f
dv/unit/debug/od_debug_tb_apb_if.sv
dv/unit/debug/od_debug_tb_core_if.sv
dv/unit/debug/od_debug_tb_pkg.sv
dv/unit/debug/od_debug_tb.sv
