// Packed SIMD and saturating ALU. Needs rtl/pkg/od_pkg.sv first.
rtl/simd/od_simd_conv.sv
rtl/simd/od_simd_shift.sv
rtl/simd/od_simd_alu.sv
