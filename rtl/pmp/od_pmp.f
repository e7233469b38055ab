// Physical memory protection, in dependency order (needs rtl/pkg first).
rtl/pmp/od_pmp.sv
