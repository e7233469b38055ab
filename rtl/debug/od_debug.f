// Debug unit: its encodings package, the core-domain side and the APB side with the
// crossings. Needs rtl/pkg/od_pkg.sv, rtl/pkg/od_bus_pkg.sv and rtl/common/od_common.f first.
rtl/debug/od_debug_pkg.sv
rtl/debug/od_debug_core.sv
rtl/debug/od_debug.sv
