// od_tcm_tb_pkg: classes of the TCM unit testbench.
package od_tcm_tb_pkg;
  `include "od_tcm_tb_secded.svh"
endpackage
