// Unit test of the bus interface unit: the design files it needs and the testbench, in
// dependency order. Paths from the repository root; use with +incdir+rtl/pkg
// +incdir+dv/unit/biu.
rtl/pkg/od_pkg.sv
rtl/pkg/od_bus_pkg.sv
-f rtl/common/od_common.f
-f rtl/biu/od_biu.f
dv/unit/biu/od_biu_tb_pkg.sv
dv/unit/biu/od_biu_tb_slave.sv
dv/unit/biu/od_biu_tb.sv
