# od_arb_rr: one-hot grant, grant implies request, bounded wait.
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_arb_rr.sv od_arb_rr_fv.sv --top od_arb_rr_fv
prep -top od_arb_rr_fv

[files]
rtl/common/od_arb_rr.sv
dv/formal/od_arb_rr_fv.sv
