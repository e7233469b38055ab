// Back end of the core: the D, E1, memory-pipe and W stage modules under od_core, with the
// DSP-extension units. Needs rtl/pkg/od_pkg.sv first.
-f rtl/core/od_core_units.f
-f rtl/bfile/od_bfile.f
-f rtl/mac/od_mac.f
-f rtl/simd/od_simd.f
-f rtl/fpu/od_fpu.f
rtl/core/od_core_pkg.sv
rtl/core/od_store_buffer.sv
rtl/core/od_lsu.sv
rtl/core/od_ext_access.sv
rtl/core/od_pipe_ctrl.sv
rtl/core/od_agu.sv
rtl/core/od_flag_pipe.sv
rtl/core/od_dsp_pipe.sv
rtl/core/od_fwd.sv
rtl/core/od_retire.sv
rtl/core/od_shadow_stack.sv
rtl/core/od_trap.sv
rtl/core/od_csr.sv
rtl/core/od_commit.sv
rtl/core/od_issue.sv
rtl/core/od_dbg_ctrl.sv
rtl/core/od_hpm.sv
rtl/core/od_stage_d.sv
rtl/core/od_stage_e1.sv
rtl/core/od_mem_pipe.sv
rtl/core/od_stage_w.sv
rtl/core/od_core.sv
