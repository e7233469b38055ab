// Fetch unit: F1 and F2 with branch prediction. Needs rtl/pkg/od_pkg.sv first.
rtl/fetch/od_btb.sv
rtl/fetch/od_bht.sv
rtl/fetch/od_ras.sv
rtl/fetch/od_fetch.sv
