// Unit test of the interrupt controller: the design files it needs and the testbench, in
// dependency order. Paths from the repository root; use with +incdir+rtl/pkg
// +incdir+dv/unit/irq.
rtl/pkg/od_pkg.sv
rtl/common/od_sync.sv
-f rtl/irq/od_irq.f
dv/unit/irq/od_irq_tb_pkg.sv
dv/unit/irq/od_irq_tb.sv
