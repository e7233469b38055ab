// od_fpu_tb_pkg: classes and constants of the FPU unit test: the vector, the vector source
// (reading the file of gen_vectors.py), the per-cycle observation, the specification's
// pipeline timing model, driver, monitor, scoreboard and environment.
package od_fpu_tb_pkg;
  import od_pkg::*;

  // the monitor samples a quarter period after the driver applied the inputs
  localparam int unsigned SampleDelayPs = 625;
  // cycles FDIV.S/FSQRT.S hold E1 (set-up, 26 iterations, hand-over)
  localparam int unsigned DivSqrtE1Cycles = 28;

  `include "od_fpu_tb_vector.svh"
  `include "od_fpu_tb_source.svh"
  `include "od_fpu_tb_obs.svh"
  `include "od_fpu_tb_pipe.svh"
  `include "od_fpu_tb_driver.svh"
  `include "od_fpu_tb_monitor.svh"
  `include "od_fpu_tb_scoreboard.svh"
  `include "od_fpu_tb_env.svh"
endpackage
