// od_fpu_tb: top of the FPU unit test. Instantiates od_fpu on the test interface and runs
// the environment (od_fpu_tb_env), which applies the vectors of +vectors=FILE (written by
// gen_vectors.py, expected values from SoftFloat) with random gaps, stalls, kills and resets
// and checks every result, its flags and its cycle against the specification.
// Clock 400 MHz (2.5 ns); inputs change at the falling edge. Plusargs: +vectors=FILE,
// +seed=N (stimulus seed, default 1), +min_vectors=N, +reset_at=C, +iterate_in_stall=0|1
// (see od_fpu_tb_env). Run with +verilator+rand+reset+2 (and +verilator+seed+N) for a random
// initial state. CfgSel (0 or 1) names the configuration of the run; the FPU has no
// configuration.
module od_fpu_tb
  import od_pkg::*;
  import od_fpu_tb_pkg::*;
#(
  // configuration of the test run (0 npu-control, 1 sensor-hub); the FPU is the same in both
  parameter int CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned HalfPeriodPs = 1250;

  if (CfgSel < 0 || CfgSel > 1) begin : gen_check_cfg_sel
    $fatal(1, "od_fpu_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  od_fpu_tb_if fpu_if (.clk_i(clk));

  od_fpu u_dut (
    .clk_i       (clk),
    .rst_ni      (fpu_if.rst_n),
    .in_valid_i  (fpu_if.in_valid),
    .in_ready_o  (fpu_if.in_ready),
    .op_i        (fpu_if.op),
    .rm_i        (fpu_if.rm),
    .a_i         (fpu_if.a),
    .b_i         (fpu_if.b),
    .c_i         (fpu_if.c),
    .kill_i      (fpu_if.kill),
    .kill_e1_i   (fpu_if.kill_e1),
    .stall_i     (fpu_if.stall),
    .divsqrt_retire_i (fpu_if.divsqrt_retire),
    .out_valid_o (fpu_if.out_valid),
    .out_result_o(fpu_if.out_result),
    .out_fflags_o(fpu_if.out_fflags),
    .out_int_o   (fpu_if.out_int)
  );

  initial begin
    od_fpu_tb_env env;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("fpu: seed %0d", seed);
    // inputs known from time 0; reset is low until the driver's first cycles release it
    fpu_if.rst_n    = 1'b0;
    fpu_if.in_valid = 1'b0;
    fpu_if.op       = FPU_ADD;
    fpu_if.rm       = '0;
    fpu_if.a        = '0;
    fpu_if.b        = '0;
    fpu_if.c        = '0;
    fpu_if.tag      = '0;
    fpu_if.kill     = 1'b0;
    fpu_if.kill_e1  = 1'b0;
    fpu_if.stall    = 1'b0;
    env = new(fpu_if);
    env.run();
  end
endmodule
