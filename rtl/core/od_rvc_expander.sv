// od_rvc_expander: expansion of a 16-bit RV32C instruction to its 32-bit equivalent.
//
// Covers every RV32C instruction of the C extension and the F-extension compressed loads and
// stores (C.FLW, C.FSW, C.FLWSP, C.FSWSP). The D-extension forms (C.FLD, C.FSD, C.FLDSP,
// C.FSDSP), the RV64/RV128-only forms and every reserved encoding raise illegal_o: the
// all-zero instruction, C.ADDI4SPN with a zero immediate, C.LWSP with rd = x0, C.JR with
// rs1 = x0, C.LUI and C.ADDI16SP with a zero immediate, shifts with shamt[5] = 1, and the
// reserved codes of quadrant 1 (C.SUBW/C.ADDW space) and quadrant 0 (funct3 = 100).
// HINT encodings (C.NOP with a non-zero immediate, C.ADDI with a zero immediate, C.LI,
// C.LUI, C.MV, C.ADD or C.SLLI with rd = x0, shifts by zero) are legal and expand to their
// base-ISA equivalents. An input with instr_i[1:0] = 2'b11 is not a 16-bit encoding and raises
// illegal_o. While illegal_o is set, instr_o is zero.
//
// Combinational; no latency, no handshake.
module od_rvc_expander
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // 16-bit instruction
  input  logic [15:0] instr_i,
  // 32-bit equivalent, and reserved or unsupported encoding
  output logic [31:0] instr_o,
  output logic        illegal_o
);

  // Quadrants (instr[1:0]).
  localparam logic [1:0] Q0 = 2'b00;
  localparam logic [1:0] Q1 = 2'b01;
  localparam logic [1:0] Q2 = 2'b10;

  // funct3 of the base-ISA instructions produced here.
  localparam logic [2:0] F3_ADD = 3'b000;
  localparam logic [2:0] F3_SLL = 3'b001;
  localparam logic [2:0] F3_WORD = 3'b010;
  localparam logic [2:0] F3_XOR = 3'b100;
  localparam logic [2:0] F3_SRL = 3'b101;
  localparam logic [2:0] F3_OR = 3'b110;
  localparam logic [2:0] F3_AND = 3'b111;
  localparam logic [2:0] F3_BEQ = 3'b000;
  localparam logic [2:0] F3_BNE = 3'b001;
  localparam logic [6:0] F7_ZERO = 7'b000_0000;
  localparam logic [6:0] F7_ALT = 7'b010_0000;  // SUB, SRA
  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;
  localparam logic [31:0] INSTR_EBREAK = 32'h0010_0073;

  // Base-ISA encoders.
  function automatic logic [31:0] enc_r(input logic [6:0] f7, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] f3,
                                        input logic [4:0] rd, input od_opcode_e opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_i(input logic [11:0] imm, input logic [4:0] rs1,
                                        input logic [2:0] f3, input logic [4:0] rd,
                                        input od_opcode_e opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] enc_s(input logic [11:0] imm, input logic [4:0] rs2,
                                        input logic [4:0] rs1, input logic [2:0] f3,
                                        input od_opcode_e opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic logic [31:0] enc_b(input logic [12:1] imm, input logic [4:0] rs1,
                                        input logic [2:0] f3);
    return {imm[12], imm[10:5], REG_ZERO, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(input logic [20:1] imm, input logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  // Register fields: full 5-bit and the 3-bit x8..x15 forms.
  logic [4:0] rd_full;
  logic [4:0] rs2_full;
  logic [4:0] rs1_short;
  logic [4:0] rs2_short;
  assign rd_full = instr_i[11:7];
  assign rs2_full = instr_i[6:2];
  assign rs1_short = {2'b01, instr_i[9:7]};
  assign rs2_short = {2'b01, instr_i[4:2]};

  // Immediates, already scaled and extended to the width of the base-ISA field.
  logic [11:0] imm_addi4spn;  // zero-extended, multiple of 4
  logic [11:0] imm_lsw;       // C.LW/C.SW/C.FLW/C.FSW offset, zero-extended
  logic [11:0] imm_ci;        // sign-extended 6-bit immediate
  logic [11:0] imm_addi16sp;  // sign-extended, multiple of 16
  logic [19:0] imm_lui;       // sign-extended nzimm[17:12]
  logic [20:1] imm_cj;        // C.J/C.JAL offset (bit 0 is zero)
  logic [12:1] imm_cb;        // C.BEQZ/C.BNEZ offset (bit 0 is zero)
  logic [11:0] imm_lwsp;      // C.LWSP/C.FLWSP offset
  logic [11:0] imm_swsp;      // C.SWSP/C.FSWSP offset
  logic [5:0]  ci_field;     // CI-format 6-bit field: shift amount or immediate

  assign imm_addi4spn = {2'b00, instr_i[10:7], instr_i[12:11], instr_i[5], instr_i[6], 2'b00};
  assign imm_lsw = {5'b0, instr_i[5], instr_i[12:10], instr_i[6], 2'b00};
  assign imm_ci = {{6{instr_i[12]}}, instr_i[12], instr_i[6:2]};
  assign imm_addi16sp = {{2{instr_i[12]}}, instr_i[12], instr_i[4:3], instr_i[5], instr_i[2],
                         instr_i[6], 4'b0000};
  assign imm_lui = {{14{instr_i[12]}}, instr_i[12], instr_i[6:2]};
  assign imm_cj = {{9{instr_i[12]}}, instr_i[12], instr_i[8], instr_i[10:9], instr_i[6],
                   instr_i[7], instr_i[2], instr_i[11], instr_i[5:3]};
  assign imm_cb = {{4{instr_i[12]}}, instr_i[12], instr_i[6:5], instr_i[2], instr_i[11:10],
                   instr_i[4:3]};
  assign imm_lwsp = {4'b0, instr_i[3:2], instr_i[12], instr_i[6:4], 2'b00};
  assign imm_swsp = {4'b0, instr_i[8:7], instr_i[12:9], 2'b00};
  assign ci_field = {instr_i[12], instr_i[6:2]};

  logic [31:0] expanded;
  logic        illegal;

  // Quadrant 0: stack-pointer-based add and register-based loads and stores.
  logic [31:0] q0_instr;
  logic        q0_illegal;

  always_comb begin
    q0_instr = '0;
    q0_illegal = 1'b0;
    unique case (instr_i[15:13])
      3'b000: begin  // C.ADDI4SPN; a zero immediate (and the all-zero word) is reserved
        q0_instr = enc_i(imm_addi4spn, REG_SP, F3_ADD, rs2_short, OPC_OP_IMM);
        q0_illegal = (imm_addi4spn == '0);
      end
      3'b010: q0_instr = enc_i(imm_lsw, rs1_short, F3_WORD, rs2_short, OPC_LOAD);  // C.LW
      3'b011: q0_instr = enc_i(imm_lsw, rs1_short, F3_WORD, rs2_short, OPC_LOAD_FP);  // C.FLW
      3'b110: q0_instr = enc_s(imm_lsw, rs2_short, rs1_short, F3_WORD, OPC_STORE);  // C.SW
      3'b111: q0_instr = enc_s(imm_lsw, rs2_short, rs1_short, F3_WORD, OPC_STORE_FP);  // C.FSW
      default: q0_illegal = 1'b1;  // C.FLD, C.FSD (no D) and the reserved funct3 = 100
    endcase
  end

  // Quadrant 1: immediates, jumps, branches and register-register arithmetic.
  logic [31:0] q1_instr;
  logic        q1_illegal;

  always_comb begin
    q1_instr = '0;
    q1_illegal = 1'b0;
    unique case (instr_i[15:13])
      3'b000: q1_instr = enc_i(imm_ci, rd_full, F3_ADD, rd_full, OPC_OP_IMM);  // C.ADDI, C.NOP
      3'b001: q1_instr = enc_j(imm_cj, REG_RA);  // C.JAL (RV32 only)
      3'b010: q1_instr = enc_i(imm_ci, REG_ZERO, F3_ADD, rd_full, OPC_OP_IMM);  // C.LI
      3'b011: begin
        if (rd_full == REG_SP) begin  // C.ADDI16SP
          q1_instr = enc_i(imm_addi16sp, REG_SP, F3_ADD, REG_SP, OPC_OP_IMM);
          q1_illegal = (imm_addi16sp == '0);
        end else begin  // C.LUI
          q1_instr = {imm_lui, rd_full, OPC_LUI};
          q1_illegal = (ci_field == '0);
        end
      end
      3'b100: begin
        unique case (instr_i[11:10])
          2'b00: begin  // C.SRLI; shamt[5] = 1 is reserved on RV32
            q1_instr = enc_r(F7_ZERO, ci_field[4:0], rs1_short, F3_SRL, rs1_short, OPC_OP_IMM);
            q1_illegal = ci_field[5];
          end
          2'b01: begin  // C.SRAI
            q1_instr = enc_r(F7_ALT, ci_field[4:0], rs1_short, F3_SRL, rs1_short, OPC_OP_IMM);
            q1_illegal = ci_field[5];
          end
          2'b10: q1_instr = enc_i(imm_ci, rs1_short, F3_AND, rs1_short, OPC_OP_IMM);  // C.ANDI
          default: begin
            // instr[12] = 1 holds C.SUBW/C.ADDW (RV64) and reserved codes.
            q1_illegal = instr_i[12];
            unique case (instr_i[6:5])
              2'b00: q1_instr = enc_r(F7_ALT, rs2_short, rs1_short, F3_ADD, rs1_short, OPC_OP);
              2'b01: q1_instr = enc_r(F7_ZERO, rs2_short, rs1_short, F3_XOR, rs1_short, OPC_OP);
              2'b10: q1_instr = enc_r(F7_ZERO, rs2_short, rs1_short, F3_OR, rs1_short, OPC_OP);
              default: begin
                q1_instr = enc_r(F7_ZERO, rs2_short, rs1_short, F3_AND, rs1_short, OPC_OP);
              end
            endcase
          end
        endcase
      end
      3'b101: q1_instr = enc_j(imm_cj, REG_ZERO);  // C.J
      3'b110: q1_instr = enc_b(imm_cb, rs1_short, F3_BEQ);  // C.BEQZ
      default: q1_instr = enc_b(imm_cb, rs1_short, F3_BNE);  // C.BNEZ
    endcase
  end

  // Quadrant 2: shift, stack-pointer-based loads and stores, jumps and moves.
  logic [31:0] q2_instr;
  logic        q2_illegal;

  always_comb begin
    q2_instr = '0;
    q2_illegal = 1'b0;
    unique case (instr_i[15:13])
      3'b000: begin  // C.SLLI; shamt[5] = 1 is reserved on RV32
        q2_instr = enc_r(F7_ZERO, ci_field[4:0], rd_full, F3_SLL, rd_full, OPC_OP_IMM);
        q2_illegal = ci_field[5];
      end
      3'b010: begin  // C.LWSP; rd = x0 is reserved
        q2_instr = enc_i(imm_lwsp, REG_SP, F3_WORD, rd_full, OPC_LOAD);
        q2_illegal = (rd_full == REG_ZERO);
      end
      3'b011: q2_instr = enc_i(imm_lwsp, REG_SP, F3_WORD, rd_full, OPC_LOAD_FP);  // C.FLWSP
      3'b100: begin
        if (!instr_i[12]) begin
          if (rs2_full == REG_ZERO) begin  // C.JR; rs1 = x0 is reserved
            q2_instr = enc_i(12'h000, rd_full, F3_ADD, REG_ZERO, OPC_JALR);
            q2_illegal = (rd_full == REG_ZERO);
          end else begin  // C.MV
            q2_instr = enc_r(F7_ZERO, rs2_full, REG_ZERO, F3_ADD, rd_full, OPC_OP);
          end
        end else if (rs2_full == REG_ZERO) begin
          if (rd_full == REG_ZERO) begin  // C.EBREAK
            q2_instr = INSTR_EBREAK;
          end else begin  // C.JALR
            q2_instr = enc_i(12'h000, rd_full, F3_ADD, REG_RA, OPC_JALR);
          end
        end else begin  // C.ADD
          q2_instr = enc_r(F7_ZERO, rs2_full, rd_full, F3_ADD, rd_full, OPC_OP);
        end
      end
      3'b110: q2_instr = enc_s(imm_swsp, rs2_full, REG_SP, F3_WORD, OPC_STORE);  // C.SWSP
      3'b111: q2_instr = enc_s(imm_swsp, rs2_full, REG_SP, F3_WORD, OPC_STORE_FP);  // C.FSWSP
      default: q2_illegal = 1'b1;  // C.FLDSP, C.FSDSP (no D)
    endcase
  end

  always_comb begin
    unique case (instr_i[1:0])
      Q0: begin
        expanded = q0_instr;
        illegal = q0_illegal;
      end
      Q1: begin
        expanded = q1_instr;
        illegal = q1_illegal;
      end
      Q2: begin
        expanded = q2_instr;
        illegal = q2_illegal;
      end
      default: begin  // a 32-bit encoding
        expanded = '0;
        illegal = 1'b1;
      end
    endcase
  end

  assign instr_o = illegal ? '0 : expanded;
  assign illegal_o = illegal;

`ifdef OD_ASSERT_ON
  // A legal expansion is a 32-bit encoding; outputs are known for a known input.
  logic in_known;   // the input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown(instr_i);
  assign out_known = !$isunknown({instr_o, illegal_o});

  a_expanded_is_32bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (illegal_o || (instr_o[1:0] == 2'b11)));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known));
`endif

endmodule
