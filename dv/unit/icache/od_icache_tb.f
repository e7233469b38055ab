// Unit test of the instruction cache: the design files it needs and the testbench, in
// dependency order. Paths from the repository root; use with +incdir+rtl/pkg
// +incdir+dv/unit/icache.
rtl/pkg/od_pkg.sv
rtl/common/od_ram_1p.sv
rtl/icache/od_icache_csr.sv
rtl/icache/od_icache.sv
dv/unit/icache/od_icache_tb_pkg.sv
dv/unit/icache/od_icache_tb.sv
