// Unit test of the instruction trace unit: the design files it needs and the testbench, in
// dependency order. Paths from the repository root; use with +incdir+rtl/pkg.
rtl/pkg/od_pkg.sv
rtl/common/od_ram_1p.sv
-f rtl/trace/od_trace.f
dv/unit/trace/od_trace_tb.sv
