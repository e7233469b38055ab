# od_spill_reg: data order, no loss or duplication, registered ready and valid.
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_spill_reg.sv od_spill_reg_fv.sv --top od_spill_reg_fv
prep -top od_spill_reg_fv

[files]
rtl/common/od_spill_reg.sv
dv/formal/od_spill_reg_fv.sv
