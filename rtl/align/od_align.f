// Align unit: fetch queue, realignment and loop buffer. Needs rtl/pkg/od_pkg.sv first.
rtl/align/od_loop_buffer.sv
rtl/align/od_align_window.sv
rtl/align/od_align.sv
