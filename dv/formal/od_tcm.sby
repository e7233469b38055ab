# od_tcm: bank arbitration, read-merge-write cycles, response timing and the slave starvation
# bound (small sizes).
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_pkg.sv od_ram_1p.sv od_tcm_ecc_pkg.sv od_tcm.sv od_tcm_fv.sv --top od_tcm_fv
prep -top od_tcm_fv
memory_map

[files]
rtl/pkg/od_pkg.sv
rtl/common/od_ram_1p.sv
rtl/tcm/od_tcm_ecc_pkg.sv
rtl/tcm/od_tcm.sv
dv/formal/od_tcm_fv.sv
