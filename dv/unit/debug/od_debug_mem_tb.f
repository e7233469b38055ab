// Unit test of the debugger's memory-access router: the design files it needs and the
// testbench, in dependency order. Paths from the repository root; use with +incdir+rtl/pkg.
rtl/pkg/od_pkg.sv
rtl/pkg/od_bus_pkg.sv
-f rtl/common/od_common.f
rtl/axi/od_tcm_port_arb.sv
rtl/debug/od_debug_mem.sv
dv/unit/debug/od_debug_mem_tb.sv
