// od_fpu_tb_vector: one test vector of the FPU unit test: the operation, its static rounding
// mode and operands, and the expected result and exception flags (from the vector file, which
// the generator fills from SoftFloat and from the F extension's definitions).
class od_fpu_tb_vector;
  int unsigned index;      // position in the vector file, also the tag on the interface
  od_fpu_op_e  op;
  logic [2:0]  rm;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] c;
  logic [31:0] result;     // expected result bits
  logic [4:0]  fflags;     // expected NV DZ OF UF NX
  int unsigned kills;      // times squashed in flight (kill_i, kill_e1_i or reset) so far

  // The F extension writes the result of these operations to an integer register.
  function bit int_dest();
    return op inside {FPU_CVT_W_S, FPU_CVT_WU_S, FPU_MV_X_W, FPU_EQ, FPU_LT, FPU_LE, FPU_CLASS};
  endfunction

  // FDIV.S and FSQRT.S iterate in E1; every other operation is pipelined.
  function bit iterative();
    return op inside {FPU_DIV, FPU_SQRT};
  endfunction

  function string sprint();
    string s;
    s = $sformatf("#%0d %s rm=%0d", index, op.name(), rm);
    s = {s, $sformatf(" a=%08h b=%08h c=%08h", a, b, c)};
    return {s, $sformatf(" -> %08h fflags=%02h", result, fflags)};
  endfunction
endclass
