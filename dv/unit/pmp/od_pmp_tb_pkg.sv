// od_pmp_tb_pkg: classes of the PMP unit testbench.
package od_pmp_tb_pkg;
  import od_pkg::*;
  `include "od_pmp_model.svh"
  `include "od_pmp_stim.svh"
endpackage
