// od_irq_if: od_top's interrupt inputs. The design synchronizes them, so the agent may change
// them at any time; it does so one time step after a rising edge of clk_i. Sources above the
// configuration's count are not connected.
interface od_irq_if (
  input logic clk_i,
  input logic rst_ni
);
  logic [63:0] irq;

  clocking cb @(posedge clk_i);
    default input #1step output #1;
    output irq;
  endclocking
endinterface
