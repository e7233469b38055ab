// Unit test of the FPU: the design files it needs, then the testbench, in dependency order.
// Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/fpu. The vector
// file comes from dv/unit/fpu/gen_vectors.py (run before the test, passed as +vectors=FILE).
rtl/pkg/od_pkg.sv
-f rtl/fpu/od_fpu.f
dv/unit/fpu/od_fpu_tb_if.sv
dv/unit/fpu/od_fpu_tb_pkg.sv
dv/unit/fpu/od_fpu_tb.sv
