// Unit test of physical memory protection: the design files it needs and the testbench, in
// dependency order. Paths from the repository root; use with +incdir+rtl/pkg
// +incdir+dv/unit/pmp.
rtl/pkg/od_pkg.sv
rtl/pmp/od_pmp.sv
dv/unit/pmp/od_pmp_tb_pkg.sv
dv/unit/pmp/od_pmp_tb.sv
