# od_arb_fixed: one-hot grant, grant implies request, fixed priority.
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_arb_fixed.sv od_arb_fixed_fv.sv --top od_arb_fixed_fv
prep -top od_arb_fixed_fv

[files]
rtl/common/od_arb_fixed.sv
dv/formal/od_arb_fixed_fv.sv
