// od_mac_tb: top of the MAC unit test. Instantiates od_mac on the test interface and runs
// the environment (od_mac_tb_env), which checks every committed operation, every W output
// and the architectural accumulators in every cycle against the C++ reference model.
// Clock 400 MHz (2.5 ns); inputs change at the falling edge. Plusargs: +seed=N (stimulus
// seed, default 1), +ops=N, +min_ops=N, +reset_at=C (see od_mac_tb_env). Run with
// +verilator+rand+reset+2 (and +verilator+seed+N) for a random initial state. CfgSel (0 or 1)
// names the configuration of the run; the unit has no configuration.
module od_mac_tb
  import od_pkg::*;
  import od_mac_tb_pkg::*;
#(
  // configuration of the test run (0 npu-control, 1 sensor-hub); the MAC unit is the same in
  // both
  parameter int unsigned CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned HalfPeriodPs = 1250;

  if (CfgSel > 1) begin : gen_check_cfg_sel
    $fatal(1, "od_mac_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  od_mac_tb_if mac_if (.clk_i(clk));

  od_mac u_dut (
    .clk_i             (clk),
    .rst_ni            (mac_if.rst_n),
    .e1_valid_i        (mac_if.e1_valid),
    .e1_op_i           (mac_if.e1_op),
    .e1_acc_dst_i      (mac_if.e1_acc_dst),
    .e1_acc_src_i      (mac_if.e1_acc_src),
    .e1_rs1_field_i    (mac_if.e1_rs1_field),
    .e1_rs2_field_i    (mac_if.e1_rs2_field),
    .e1_a_i            (mac_if.e1_a),
    .e1_b_i            (mac_if.e1_b),
    .e1_en_i           (mac_if.e1_en),
    .e2_en_i           (mac_if.e2_en),
    .e2_kill_i         (mac_if.e2_kill),
    .w_kill_i          (mac_if.w_kill),
    .w_gpr_valid_o     (mac_if.w_gpr_valid),
    .w_gpr_result_o    (mac_if.w_gpr_result),
    .w_acc_we_o        (mac_if.w_acc_we),
    .w_z_o             (mac_if.w_z),
    .w_n_o             (mac_if.w_n),
    .w_v_o             (mac_if.w_v),
    .acc_o             (mac_if.acc),
    .acc_restore_i     (mac_if.acc_restore),
    .acc_restore_data_i(mac_if.acc_restore_data)
  );

  initial begin
    od_mac_tb_env env;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("mac: seed %0d", seed);
    mac_if.rst_n = 1'b0;
    env = new(mac_if);
    env.run();
  end
endmodule
