// Interrupt controller: pipelined resolution, per-source morphing, registers and control.
// Needs rtl/pkg/od_pkg.sv and rtl/common/od_sync.sv first.
rtl/irq/od_irq_resolve.sv
rtl/irq/od_irq_morph.sv
rtl/irq/od_irq_berr.sv
rtl/irq/od_irq_ctrl.sv
