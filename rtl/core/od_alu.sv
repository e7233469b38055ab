// od_alu: integer ALU of the base ISA (one per issue slot).
//
// Add, subtract, shifts, signed and unsigned set-less-than and the logic operations on two
// 32-bit operands; ALU_PASS_B returns operand b (LUI). Shifts use b[4:0]. Undefined operation
// codes return zero. One shared 33-bit subtractor produces SUB, SLT and SLTU.
//
// Combinational; no latency, no handshake. The E1 budget is the operand forwarding multiplexer
// followed by one 32-bit add.
module od_alu
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // operation and operands
  input  od_alu_op_e  op_i,
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // result
  output logic [31:0] result_o
);

  logic [32:0] diff;  // {borrow, a - b}
  logic        lt_unsigned;
  logic        lt_signed;
  logic [4:0]  shamt;

  assign diff = {1'b0, a_i} - {1'b0, b_i};
  assign lt_unsigned = diff[32];
  assign lt_signed = (a_i[31] != b_i[31]) ? a_i[31] : diff[31];
  assign shamt = b_i[4:0];

  always_comb begin
    unique case (op_i)
      ALU_ADD: result_o = a_i + b_i;
      ALU_SUB: result_o = diff[31:0];
      ALU_SLL: result_o = a_i << shamt;
      ALU_SLT: result_o = {31'b0, lt_signed};
      ALU_SLTU: result_o = {31'b0, lt_unsigned};
      ALU_XOR: result_o = a_i ^ b_i;
      ALU_SRL: result_o = a_i >> shamt;
      ALU_SRA: result_o = $unsigned($signed(a_i) >>> shamt);
      ALU_OR: result_o = a_i | b_i;
      ALU_AND: result_o = a_i & b_i;
      ALU_PASS_B: result_o = b_i;
      default: result_o = '0;
    endcase
  end

`ifdef OD_ASSERT_ON
  // Known inputs give a known result.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({op_i, a_i, b_i});
  assign out_known = !$isunknown(result_o);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known));
`endif

endmodule
