// od_branch_unit: branch and jump resolution in E1.
//
// Evaluates the condition of BEQ, BNE, BLT, BGE, BLTU and BGEU on rs1 and rs2 (JAL and JALR
// are always taken) and selects the next pc: the taken target or the sequential pc, both
// formed in D, or rs1 + imm with bit 0 cleared for JALR, the one target that needs a
// forwarded operand. It also tells whether the next pc equals the sequential pc and the
// predicted pc: from the compares formed in D, or for a taken JALR from two compares after
// its adder. The sequential pc is the link address.
//
// Combinational; no latency, no handshake. After the forwarding multiplexer: the condition
// (one compare chain) and, for JALR, one adder followed by 32-bit equality compares, in
// parallel; never two carry chains in series.
module od_branch_unit
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // operation and operands
  input  od_br_op_e   op_i,
  input  logic [31:0] rs1_i,
  input  logic [31:0] rs2_i,
  input  logic [31:0] imm_i,
  // targets and prediction compares formed in D
  input  logic [31:0] seq_pc_i,
  input  logic [31:0] taken_pc_i,
  input  logic [31:0] pred_pc_i,
  input  logic        seq_ok_i,        // pred_pc_i == seq_pc_i
  input  logic        taken_ok_i,      // pred_pc_i == taken_pc_i
  input  logic        taken_is_seq_i,  // taken_pc_i == seq_pc_i
  // resolution
  output logic        taken_o,
  output logic [31:0] next_pc_o,
  output logic        next_is_seq_o,   // next_pc_o == seq_pc_i
  output logic        pred_ok_o        // next_pc_o == pred_pc_i
);

  logic        equal;
  logic        lt_signed;
  logic        lt_unsigned;
  logic        jalr;
  logic [31:0] jalr_sum;
  logic [31:0] jalr_target;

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

  assign jalr = (op_i == BR_JALR);
  assign jalr_sum = rs1_i + imm_i;
  assign jalr_target = jalr_sum & ~32'h1;

  always_comb begin
    if (!taken_o) begin
      next_pc_o = seq_pc_i;
      next_is_seq_o = 1'b1;
      pred_ok_o = seq_ok_i;
    end else if (jalr) begin
      next_pc_o = jalr_target;
      next_is_seq_o = (jalr_target == seq_pc_i);
      pred_ok_o = (jalr_target == pred_pc_i);
    end else begin
      next_pc_o = taken_pc_i;
      next_is_seq_o = taken_is_seq_i;
      pred_ok_o = taken_ok_i;
    end
  end

`ifdef OD_ASSERT_ON
  // Known inputs give known outputs.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({op_i, rs1_i, rs2_i, imm_i, seq_pc_i, taken_pc_i, pred_pc_i,
                                 seq_ok_i, taken_ok_i, taken_is_seq_i});
  assign out_known = !$isunknown({taken_o, next_pc_o, next_is_seq_o, pred_ok_o});

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known));
`endif

endmodule
