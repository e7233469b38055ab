// Instruction trace unit. Needs rtl/pkg/od_pkg.sv and rtl/common/od_ram_1p.sv before it.
rtl/trace/od_trace_pkg.sv
rtl/trace/od_trace_pkt_stage.sv
rtl/trace/od_trace_encoder.sv
rtl/trace/od_trace_packer.sv
rtl/trace/od_trace_buf.sv
rtl/trace/od_trace_regs.sv
rtl/trace/od_trace.sv
