// Align unit: fetch queue and realignment. Needs rtl/pkg/od_pkg.sv first.
rtl/align/od_align.sv
