// Unit test of the align unit: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/align.
rtl/pkg/od_pkg.sv
-f rtl/align/od_align.f
dv/unit/align/od_align_if.sv
dv/unit/align/od_align_tb_pkg.sv
dv/unit/align/od_align_tb.sv
