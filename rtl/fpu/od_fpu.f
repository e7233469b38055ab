// FPU (slot 1). Needs rtl/pkg/od_pkg.sv first.
rtl/fpu/od_fpu_pkg.sv
rtl/fpu/od_fpu_lzc.sv
rtl/fpu/od_fpu_misc.sv
rtl/fpu/od_fpu_fma.sv
rtl/fpu/od_fpu_norm.sv
rtl/fpu/od_fpu_round.sv
rtl/fpu/od_fpu_f2i.sv
rtl/fpu/od_fpu_divsqrt.sv
rtl/fpu/od_fpu.sv
