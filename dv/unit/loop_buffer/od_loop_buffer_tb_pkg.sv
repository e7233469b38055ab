// od_loop_buffer_tb_pkg: classes of the loop-buffer unit testbench.
package od_loop_buffer_tb_pkg;
  `include "od_loop_buffer_model.svh"
endpackage
