// od_hpm_tb_pkg: classes of the event-counter unit testbench.
package od_hpm_tb_pkg;
  import od_pkg::*;
  `include "od_hpm_model.svh"
endpackage
