// od_irq_agent: drives od_top's interrupt inputs: levels (set, clear) and edges (a pulse of
// a given number of clk_i cycles). Idle by default: every source low.
class od_irq_agent;
  virtual od_irq_if vif;
  logic [63:0] irq_q;

  function new(virtual od_irq_if vif);
    this.vif = vif;
    irq_q = '0;
  endfunction

  task drive();
    @(vif.cb);
    vif.cb.irq <= irq_q;
  endtask

  task reset();
    irq_q = '0;
    drive();
  endtask

  task set_level(int unsigned source, bit level);
    irq_q[source] = level;
    drive();
  endtask

  task pulse(int unsigned source, int unsigned cycles);
    irq_q[source] = 1'b1;
    drive();
    repeat (cycles - 1) @(vif.cb);
    irq_q[source] = 1'b0;
    drive();
  endtask
endclass
