# od_biu: read and write credit counters within their limits and never below zero, grants
# only with a free credit, ordering and AXI stability (npu-control and sensor-hub limits).
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON od_pkg.sv od_bus_pkg.sv od_spill_reg.sv od_fifo.sv od_biu.sv od_axi_slave_fv.sv od_biu_fv.sv --top od_biu_fv
prep -top od_biu_fv
memory_map

[files]
rtl/pkg/od_pkg.sv
rtl/pkg/od_typedef.svh
rtl/pkg/od_bus_pkg.sv
rtl/common/od_spill_reg.sv
rtl/common/od_fifo.sv
rtl/biu/od_biu.sv
dv/formal/od_axi_slave_fv.sv
dv/formal/od_biu_fv.sv
