// od_fpu_tb_if: the signals of the FPU (od_fpu) for the unit test's driver and monitor. The
// driver changes the inputs at the falling edge of clk_i; the monitor samples inputs and
// outputs a quarter period later, before the rising edge that ends the cycle. tag is
// testbench-only: the index of the vector presented in E1 (meaningful while in_valid is high).
interface od_fpu_tb_if (
  input logic clk_i
);
  import od_pkg::*;

  logic              rst_n;
  // E1 issue
  logic              in_valid;
  logic              in_ready;
  od_fpu_op_e        op;
  logic       [ 2:0] rm;
  logic       [31:0] a;
  logic       [31:0] b;
  logic       [31:0] c;
  int unsigned       tag;
  // pipeline control
  logic              kill;
  logic              kill_e1;
  logic              stall;
  logic              divsqrt_retire;  // the FDIV.S/FSQRT.S in W retires (W delivers it)
  // W result
  logic              out_valid;
  logic       [31:0] out_result;
  logic       [ 4:0] out_fflags;
  logic              out_int;
endinterface
