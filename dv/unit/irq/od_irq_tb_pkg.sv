// od_irq_tb_pkg: classes of the interrupt controller's unit testbench.
package od_irq_tb_pkg;
  `include "od_irq_model.svh"
  `include "od_irq_morph_check.svh"
endpackage
