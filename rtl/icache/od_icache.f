// Instruction cache. Needs rtl/pkg/od_pkg.sv and rtl/common/od_ram_1p.sv first.
rtl/icache/od_icache_csr.sv
rtl/icache/od_icache.sv
