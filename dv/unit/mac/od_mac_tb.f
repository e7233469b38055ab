// Unit test of the MAC unit: the design files it needs, the testbench, its lint waivers, the
// reference-model shim and the reference model, in dependency order. Paths from the
// repository root; use with +incdir+rtl/pkg +incdir+dv/unit/mac.
rtl/pkg/od_pkg.sv
-f rtl/mac/od_mac.f
dv/unit/mac/od_mac_tb.vlt
dv/unit/mac/od_mac_tb_if.sv
dv/unit/mac/od_mac_tb_pkg.sv
dv/unit/mac/od_mac_tb.sv
dv/unit/mac/od_mac_ref.cc
dv/model/od_model.cc
dv/model/od_model_dsp.cc
dv/model/od_model_fp.cc
