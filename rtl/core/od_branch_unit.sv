// od_branch_unit: branch and jump resolution in E1.
//
// Evaluates the condition of BEQ, BNE, BLT, BGE, BLTU and BGEU on rs1 and rs2 (JAL and JALR
// are always taken), computes the target (pc + imm; rs1 + imm with bit 0 cleared for JALR),
// the link address and the next pc (the target when taken, else the sequential pc). The
// sequential pc and the link address are pc + 2 for a 16-bit instruction and pc + 4 otherwise.
// The core compares next_pc_o with the predicted next pc to detect a mispredict.
//
// Combinational; no latency, no handshake. Three parallel 32-bit adders (compare, target,
// link) follow the operand forwarding multiplexer.
module od_branch_unit
  import od_pkg::*;
(
  // operation and operands
  input  od_br_op_e   op_i,
  input  logic [31:0] rs1_i,
  input  logic [31:0] rs2_i,
  input  logic [31:0] pc_i,
  input  logic [31:0] imm_i,
  input  logic        compressed_i,
  // resolution
  output logic        taken_o,
  output logic [31:0] next_pc_o,
  output logic [31:0] link_o
);

  logic        equal;
  logic        lt_signed;
  logic        lt_unsigned;
  logic [31:0] target_base;
  logic [31:0] target_sum;
  logic [31:0] target;

  assign equal = (rs1_i == rs2_i);
  assign lt_signed = ($signed(rs1_i) < $signed(rs2_i));
  assign lt_unsigned = (rs1_i < rs2_i);

  always_comb begin
    unique case (op_i)
      BR_BEQ: taken_o = equal;
      BR_BNE: taken_o = !equal;
      BR_BLT: taken_o = lt_signed;
      BR_BGE: taken_o = !lt_signed;
      BR_BLTU: taken_o = lt_unsigned;
      BR_BGEU: taken_o = !lt_unsigned;
      default: taken_o = 1'b1;  // BR_JAL, BR_JALR
    endcase
  end

  assign target_base = (op_i == BR_JALR) ? rs1_i : pc_i;
  assign target_sum = target_base + imm_i;
  assign target = (op_i == BR_JALR) ? {target_sum[31:1], 1'b0} : target_sum;
  assign link_o = pc_i + (compressed_i ? 32'd2 : 32'd4);
  assign next_pc_o = taken_o ? target : link_o;

`ifdef OD_ASSERT_ON
  always_comb begin
    if (!$isunknown({op_i, rs1_i, rs2_i, pc_i, imm_i, compressed_i})) begin
      a_known : assert (!$isunknown({taken_o, next_pc_o, link_o}));
    end
  end
`endif

endmodule
