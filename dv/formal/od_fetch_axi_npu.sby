# od_fetch_axi: the AXI line prefetch's held-line credits within the configuration's
# outstanding reads, room in its line buffer for every response, no restart while F2 waits,
# with a real od_biu behind it (npu-control limits).
# Run from the repository root (file paths are relative to it). The engine proves the
# properties for every reachable state (no depth bound); a failure comes with a trace.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DOD_ASSERT_ON -G CfgSel=0 od_pkg.sv od_bus_pkg.sv od_spill_reg.sv od_fifo.sv od_biu.sv od_axi_slave_fv.sv od_fetch_axi.sv od_fetch_axi_fv.sv --top od_fetch_axi_fv
prep -top od_fetch_axi_fv
memory_map

[files]
rtl/pkg/od_pkg.sv
rtl/pkg/od_typedef.svh
rtl/pkg/od_bus_pkg.sv
rtl/common/od_spill_reg.sv
rtl/common/od_fifo.sv
rtl/biu/od_biu.sv
rtl/fetch/od_fetch_axi.sv
dv/formal/od_axi_slave_fv.sv
dv/formal/od_fetch_axi_fv.sv
