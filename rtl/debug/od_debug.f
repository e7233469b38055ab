// Debug unit: its encodings package, the core-domain side, the memory-access router, the APB
// side with the crossings, and the watchpoint compare used in the core. Needs
// rtl/pkg/od_pkg.sv, rtl/pkg/od_bus_pkg.sv, rtl/common/od_common.f and
// rtl/axi/od_tcm_port_arb.sv first.
rtl/debug/od_debug_pkg.sv
rtl/debug/od_debug_core.sv
rtl/debug/od_debug_mem.sv
rtl/debug/od_debug.sv
rtl/debug/od_debug_watch.sv
