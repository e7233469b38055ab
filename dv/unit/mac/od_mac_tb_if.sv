// od_mac_tb_if: the signals of the MAC unit (od_mac) for the unit test's driver and monitor.
// The driver changes the inputs at the falling edge of clk_i; the monitor samples the outputs
// a quarter period later, before the rising edge that ends the cycle.
interface od_mac_tb_if (
  input logic clk_i
);
  import od_pkg::*;

  logic                     rst_n;
  // E1 operation entry
  logic                     e1_valid;
  od_dsp_op_t               e1_op;
  logic       [        1:0] e1_acc_dst;
  logic       [        1:0] e1_acc_src;
  logic       [        4:0] e1_rs1_field;
  logic       [        4:0] e1_rs2_field;
  logic       [       31:0] e1_a;
  logic       [       31:0] e1_b;
  // pipeline control
  logic                     e1_en;
  logic                     e2_en;
  logic                     e2_kill;
  logic                     w_kill;
  // W results
  logic                     w_gpr_valid;
  logic       [       31:0] w_gpr_result;
  logic                     w_acc_we;
  logic                     w_z;
  logic                     w_n;
  logic                     w_v;
  // accumulators
  logic       [ACC_W-1:0]   acc                [NUM_ACC];
  logic                     acc_restore;
  logic       [ACC_W-1:0]   acc_restore_data   [NUM_ACC];
endinterface
