// Unit test of the TCM with ECC: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/tcm.
rtl/pkg/od_pkg.sv
-f rtl/common/od_common.f
-f rtl/tcm/od_tcm.f
dv/unit/tcm/od_tcm_tb_pkg.sv
dv/unit/tcm/od_tcm_tb.sv
