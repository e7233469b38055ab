# od_fifo: count bounds, no overflow or underflow, data order (depth 2 and depth 3).
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_fifo.sv od_fifo_fv.sv --top od_fifo_fv
prep -top od_fifo_fv
memory_map

[files]
rtl/common/od_fifo.sv
dv/formal/od_fifo_fv.sv
