// Back end of the core: decode, issue, E1, E2, W. Needs rtl/pkg/od_pkg.sv first.
-f rtl/core/od_core_units.f
rtl/core/od_store_buffer.sv
rtl/core/od_lsu.sv
rtl/core/od_csr.sv
rtl/core/od_issue.sv
rtl/core/od_core.sv
