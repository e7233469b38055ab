// Unit test of the event counters: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/hpm.
rtl/pkg/od_pkg.sv
rtl/core/od_hpm.sv
dv/unit/hpm/od_hpm_tb_pkg.sv
dv/unit/hpm/od_hpm_tb.sv
