// Fetch unit: F1 and F2 with branch prediction and AXI line prefetch. Needs rtl/pkg and
// rtl/common first.
rtl/fetch/od_btb.sv
rtl/fetch/od_bht.sv
rtl/fetch/od_ras.sv
rtl/fetch/od_fetch_axi.sv
rtl/fetch/od_fetch.sv
