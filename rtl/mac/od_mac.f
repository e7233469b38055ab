// MAC unit: E1 products, E2 accumulate and extract, accumulators. Needs rtl/pkg/od_pkg.sv first.
rtl/mac/od_mac_mult.sv
rtl/mac/od_mac_ext.sv
rtl/mac/od_mac_acc.sv
rtl/mac/od_mac.sv
