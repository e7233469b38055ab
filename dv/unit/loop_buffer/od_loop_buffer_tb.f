// Unit test of the loop buffer: the design files it needs and the testbench, in dependency
// order. Paths from the repository root; use with +incdir+rtl/pkg +incdir+dv/unit/loop_buffer.
rtl/pkg/od_pkg.sv
rtl/align/od_loop_buffer.sv
dv/unit/loop_buffer/od_loop_buffer_tb_pkg.sv
dv/unit/loop_buffer/od_loop_buffer_tb.sv
