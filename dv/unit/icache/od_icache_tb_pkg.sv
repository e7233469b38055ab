// od_icache_tb_pkg: classes of the instruction-cache unit testbench.
package od_icache_tb_pkg;
  `include "od_icache_model.svh"
  `include "od_icache_tb_mem.svh"
endpackage
