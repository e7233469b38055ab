// od_fpu_tb_obs: what the monitor saw in one cycle: the inputs the driver applied (with the
// tag of the vector in E1) and the outputs of the FPU, sampled after they settled.
class od_fpu_tb_obs;
  longint unsigned cycle;
  bit              rst_n;
  bit              in_valid;
  bit              in_ready;
  int unsigned     tag;
  od_pkg::od_fpu_op_e op;
  logic [31:0]     a;
  logic [31:0]     b;
  bit              divsqrt_retire;
  bit              stall;
  bit              kill;
  bit              kill_e1;
  bit              out_valid;
  logic [31:0]     out_result;
  logic [4:0]      out_fflags;
  bit              out_int;
endclass
