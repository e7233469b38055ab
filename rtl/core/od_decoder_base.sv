// od_decoder_base: decode of RV32I, M, Zicsr, FENCE, FENCE.I, the privileged instructions and
// the F extension (single precision) for od_decoder.
//
// ins_i is the 32-bit instruction (the expansion of a 16-bit one); dflt_i carries the fields
// every group shares (raw register fields, integer classes, no unit, no reads or writes). Each
// output is the decode of ins_i as if it belonged to that group; od_decoder selects one by
// the major opcode and applies the predicate, slot and trap rules. A reserved encoding within
// a group sets illegal; with fp_off_i (mstatus.FS = Off) every F instruction is illegal.
// Combinational; no latency, no handshake.
module od_decoder_base
  import od_pkg::*;
(
  // instruction and shared defaults
  input  logic [31:0] ins_i,
  input  od_decoded_t dflt_i,
  input  logic        fp_off_i,    // mstatus.FS = Off
  // decode per group
  output od_decoded_t dec_int_o,   // LUI, AUIPC, JAL, JALR, BRANCH, LOAD, STORE, OP-IMM, OP
  output od_decoded_t dec_sys_o,   // MISC-MEM, SYSTEM
  output od_decoded_t dec_fp_o     // LOAD-FP, STORE-FP, MADD..NMADD, OP-FP
);

  // Base-ISA function fields.
  localparam logic [2:0] F3_BEQ = 3'b000;
  localparam logic [2:0] F3_BNE = 3'b001;
  localparam logic [2:0] F3_BLT = 3'b100;
  localparam logic [2:0] F3_BGE = 3'b101;
  localparam logic [2:0] F3_BLTU = 3'b110;
  localparam logic [2:0] F3_BGEU = 3'b111;
  localparam logic [2:0] F3_LB = 3'b000;
  localparam logic [2:0] F3_LH = 3'b001;
  localparam logic [2:0] F3_LW = 3'b010;
  localparam logic [2:0] F3_LBU = 3'b100;
  localparam logic [2:0] F3_LHU = 3'b101;
  localparam logic [2:0] F3_ADD = 3'b000;
  localparam logic [2:0] F3_SLL = 3'b001;
  localparam logic [2:0] F3_SLT = 3'b010;
  localparam logic [2:0] F3_SLTU = 3'b011;
  localparam logic [2:0] F3_XOR = 3'b100;
  localparam logic [2:0] F3_SR = 3'b101;
  localparam logic [2:0] F3_OR = 3'b110;
  localparam logic [2:0] F3_AND = 3'b111;
  localparam logic [2:0] F3_FENCE = 3'b000;
  localparam logic [2:0] F3_FENCE_I = 3'b001;
  localparam logic [2:0] F3_PRIV = 3'b000;
  localparam logic [2:0] F3_CSR_RSVD = 3'b100;
  localparam logic [6:0] F7_BASE = 7'b000_0000;
  localparam logic [6:0] F7_ALT = 7'b010_0000;  // SUB, SRA
  localparam logic [6:0] F7_MULDIV = 7'b000_0001;
  localparam logic [31:0] INSTR_ECALL = 32'h0000_0073;
  localparam logic [31:0] INSTR_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INSTR_MRET = 32'h3020_0073;
  localparam logic [31:0] INSTR_WFI = 32'h1050_0073;

  // F-extension function fields (funct7 of OP-FP; fmt S = 2'b00 in the FMA group).
  localparam logic [6:0] F7_FADD = 7'b000_0000;
  localparam logic [6:0] F7_FSUB = 7'b000_0100;
  localparam logic [6:0] F7_FMUL = 7'b000_1000;
  localparam logic [6:0] F7_FDIV = 7'b000_1100;
  localparam logic [6:0] F7_FSQRT = 7'b010_1100;
  localparam logic [6:0] F7_FSGNJ = 7'b001_0000;
  localparam logic [6:0] F7_FMINMAX = 7'b001_0100;
  localparam logic [6:0] F7_FCVT_W_S = 7'b110_0000;
  localparam logic [6:0] F7_FCVT_S_W = 7'b110_1000;
  localparam logic [6:0] F7_FMV_X_W = 7'b111_0000;  // also FCLASS.S
  localparam logic [6:0] F7_FCMP = 7'b101_0000;
  localparam logic [6:0] F7_FMV_W_X = 7'b111_1000;
  localparam logic [1:0] FMT_S = 2'b00;
  localparam logic [2:0] RM_RSVD5 = 3'b101;
  localparam logic [2:0] RM_RSVD6 = 3'b110;

  // ------------------------------------------------------------------------------------------
  // Instruction fields
  // ------------------------------------------------------------------------------------------
  od_opcode_e  opcode;
  logic [4:0]  f_rd;
  logic [4:0]  f_rs1;
  logic [4:0]  f_rs2;
  logic [2:0]  funct3;
  logic [6:0]  funct7;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] imm_rs1;  // zero-extended rs1 field (CSR immediate)
  logic [31:0] imm_rs2;  // zero-extended rs2 field (shift amount)
  od_decoded_t dflt;
  logic [31:0] ins;

  assign ins = ins_i;
  assign dflt = dflt_i;
  assign opcode = od_opcode_e'(ins[6:0]);
  assign f_rd = dflt_i.rd;
  assign f_rs1 = dflt_i.rs1;
  assign f_rs2 = dflt_i.rs2;
  assign funct3 = dflt_i.dsp_op.funct3;
  assign funct7 = ins[31:25];
  assign imm_i = {{20{ins[31]}}, ins[31:20]};
  assign imm_s = {{20{ins[31]}}, ins[31:25], ins[11:7]};
  assign imm_b = {{19{ins[31]}}, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0};
  assign imm_u = {ins[31:12], 12'h000};
  assign imm_j = {{11{ins[31]}}, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0};
  assign imm_rs1 = {27'b0, f_rs1};
  assign imm_rs2 = {27'b0, f_rs2};

  // ------------------------------------------------------------------------------------------
  // RV32I and M: upper immediates, jumps, branches, loads, stores, integer arithmetic
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_int;

  always_comb begin
    dec_int = dflt;
    unique case (opcode)
      OPC_LUI: begin
        dec_int.unit = UNIT_ALU;
        dec_int.alu_op = ALU_PASS_B;
        dec_int.imm = imm_u;
        dec_int.use_imm = 1'b1;
        dec_int.rd_we = 1'b1;
      end
      OPC_AUIPC: begin
        dec_int.unit = UNIT_ALU;
        dec_int.imm = imm_u;
        dec_int.use_imm = 1'b1;
        dec_int.use_pc = 1'b1;
        dec_int.rd_we = 1'b1;
      end
      OPC_JAL: begin
        dec_int.unit = UNIT_BRANCH;
        dec_int.br_op = BR_JAL;
        dec_int.imm = imm_j;
        dec_int.rd_we = 1'b1;
      end
      OPC_JALR: begin
        dec_int.unit = UNIT_BRANCH;
        dec_int.br_op = BR_JALR;
        dec_int.imm = imm_i;
        dec_int.rs1_used = 1'b1;
        dec_int.rd_we = 1'b1;
        dec_int.illegal = (funct3 != 3'b000);
      end
      OPC_BRANCH: begin
        dec_int.unit = UNIT_BRANCH;
        dec_int.imm = imm_b;
        dec_int.rs1_used = 1'b1;
        dec_int.rs2_used = 1'b1;
        unique case (funct3)
          F3_BEQ: dec_int.br_op = BR_BEQ;
          F3_BNE: dec_int.br_op = BR_BNE;
          F3_BLT: dec_int.br_op = BR_BLT;
          F3_BGE: dec_int.br_op = BR_BGE;
          F3_BLTU: dec_int.br_op = BR_BLTU;
          F3_BGEU: dec_int.br_op = BR_BGEU;
          default: dec_int.illegal = 1'b1;
        endcase
      end
      OPC_LOAD: begin
        dec_int.unit = UNIT_LSU;
        dec_int.imm = imm_i;
        dec_int.use_imm = 1'b1;
        dec_int.rs1_used = 1'b1;
        dec_int.rd_we = 1'b1;
        dec_int.mem_unsigned = (funct3 == F3_LBU) || (funct3 == F3_LHU);
        unique case (funct3)
          F3_LB, F3_LBU: dec_int.mem_size = MEM_B;
          F3_LH, F3_LHU: dec_int.mem_size = MEM_H;
          F3_LW: dec_int.mem_size = MEM_W;
          default: dec_int.illegal = 1'b1;
        endcase
      end
      OPC_STORE: begin
        dec_int.unit = UNIT_LSU;
        dec_int.imm = imm_s;
        dec_int.use_imm = 1'b1;
        dec_int.rs1_used = 1'b1;
        dec_int.rs2_used = 1'b1;
        dec_int.mem_store = 1'b1;
        unique case (funct3)
          F3_LB: dec_int.mem_size = MEM_B;
          F3_LH: dec_int.mem_size = MEM_H;
          F3_LW: dec_int.mem_size = MEM_W;
          default: dec_int.illegal = 1'b1;
        endcase
      end
      OPC_OP_IMM: begin
        dec_int.unit = UNIT_ALU;
        dec_int.imm = imm_i;
        dec_int.use_imm = 1'b1;
        dec_int.rs1_used = 1'b1;
        dec_int.rd_we = 1'b1;
        unique case (funct3)
          F3_ADD: dec_int.alu_op = ALU_ADD;
          F3_SLT: dec_int.alu_op = ALU_SLT;
          F3_SLTU: dec_int.alu_op = ALU_SLTU;
          F3_XOR: dec_int.alu_op = ALU_XOR;
          F3_OR: dec_int.alu_op = ALU_OR;
          F3_AND: dec_int.alu_op = ALU_AND;
          F3_SLL: begin
            dec_int.alu_op = ALU_SLL;
            dec_int.imm = imm_rs2;
            dec_int.illegal = (funct7 != F7_BASE);
          end
          default: begin  // F3_SR
            dec_int.alu_op = (funct7 == F7_ALT) ? ALU_SRA : ALU_SRL;
            dec_int.imm = imm_rs2;
            dec_int.illegal = (funct7 != F7_BASE) && (funct7 != F7_ALT);
          end
        endcase
      end
      default: begin  // OPC_OP
        dec_int.unit = UNIT_ALU;
        dec_int.rs1_used = 1'b1;
        dec_int.rs2_used = 1'b1;
        dec_int.rd_we = 1'b1;
        dec_int.mul_op = od_mul_op_e'(funct3[1:0]);
        dec_int.div_op = od_div_op_e'(funct3[1:0]);
        unique case (funct7)
          F7_BASE: begin
            unique case (funct3)
              F3_ADD: dec_int.alu_op = ALU_ADD;
              F3_SLL: dec_int.alu_op = ALU_SLL;
              F3_SLT: dec_int.alu_op = ALU_SLT;
              F3_SLTU: dec_int.alu_op = ALU_SLTU;
              F3_XOR: dec_int.alu_op = ALU_XOR;
              F3_SR: dec_int.alu_op = ALU_SRL;
              F3_OR: dec_int.alu_op = ALU_OR;
              default: dec_int.alu_op = ALU_AND;
            endcase
          end
          F7_ALT: begin
            dec_int.alu_op = (funct3 == F3_SR) ? ALU_SRA : ALU_SUB;
            dec_int.illegal = (funct3 != F3_ADD) && (funct3 != F3_SR);
          end
          F7_MULDIV: dec_int.unit = funct3[2] ? UNIT_DIV : UNIT_MUL;
          default: dec_int.illegal = 1'b1;
        endcase
      end
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // MISC-MEM and SYSTEM: fences, privileged instructions, Zicsr
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_sys;

  always_comb begin
    dec_sys = dflt;
    dec_sys.unit = UNIT_SYS;
    if (opcode == OPC_MISC_MEM) begin
      // The fm, pred, succ, rs1 and rd fields of FENCE and the unused fields of FENCE.I are
      // ignored, as the unprivileged specification requires of base implementations.
      dec_sys.sys_op = (funct3 == F3_FENCE_I) ? SYS_FENCE_I : SYS_FENCE;
      dec_sys.illegal = (funct3 != F3_FENCE) && (funct3 != F3_FENCE_I);
    end else if (funct3 == F3_PRIV) begin
      unique case (ins)
        INSTR_ECALL: dec_sys.sys_op = SYS_ECALL;
        INSTR_EBREAK: dec_sys.sys_op = SYS_EBREAK;
        INSTR_MRET: dec_sys.sys_op = SYS_MRET;
        INSTR_WFI: dec_sys.sys_op = SYS_WFI;
        default: dec_sys.illegal = 1'b1;
      endcase
    end else begin
      // CSRRW/S/C read rs1; CSRRWI/SI/CI take the zero-extended rs1 field as imm. The CSR
      // file suppresses the write of CSRRS/C with rs1 field 0 and the read of CSRRW with
      // rd = x0 from the raw rs1 and rd fields.
      dec_sys.unit = UNIT_CSR;
      dec_sys.csr_op = od_csr_op_e'(funct3[1:0]);
      dec_sys.rd_we = 1'b1;
      dec_sys.rs1_used = !funct3[2];
      dec_sys.use_imm = funct3[2];
      dec_sys.imm = imm_rs1;
      dec_sys.illegal = (funct3 == F3_CSR_RSVD);
    end
  end

  // ------------------------------------------------------------------------------------------
  // F extension: FP loads and stores, fused multiply-add, OP-FP
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_fp;
  logic        rm_illegal;

  assign rm_illegal = (funct3 == RM_RSVD5) || (funct3 == RM_RSVD6);

  always_comb begin
    dec_fp = dflt;
    dec_fp.unit = UNIT_FPU;
    dec_fp.rs1_class = RC_FP;
    dec_fp.rs2_class = RC_FP;
    dec_fp.rd_class = RC_FP;
    dec_fp.rs1_used = 1'b1;
    dec_fp.rd_we = 1'b1;
    unique case (opcode)
      OPC_LOAD_FP: begin  // FLW: integer base, FP destination
        dec_fp.unit = UNIT_LSU;
        dec_fp.rs1_class = RC_INT;
        dec_fp.imm = imm_i;
        dec_fp.use_imm = 1'b1;
        dec_fp.illegal = (funct3 != F3_LW);
      end
      OPC_STORE_FP: begin  // FSW: integer base, FP data
        dec_fp.unit = UNIT_LSU;
        dec_fp.rs1_class = RC_INT;
        dec_fp.rs2_used = 1'b1;
        dec_fp.rd_we = 1'b0;
        dec_fp.mem_store = 1'b1;
        dec_fp.imm = imm_s;
        dec_fp.use_imm = 1'b1;
        dec_fp.illegal = (funct3 != F3_LW);
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        dec_fp.rs2_used = 1'b1;
        dec_fp.rs3_used = 1'b1;
        unique case (opcode)
          OPC_MADD: dec_fp.fpu_op = FPU_MADD;
          OPC_MSUB: dec_fp.fpu_op = FPU_MSUB;
          OPC_NMSUB: dec_fp.fpu_op = FPU_NMSUB;
          default: dec_fp.fpu_op = FPU_NMADD;
        endcase
        dec_fp.illegal = (ins[26:25] != FMT_S) || rm_illegal;
      end
      default: begin  // OPC_OP_FP
        dec_fp.rs2_used = 1'b1;
        unique case (funct7)
          F7_FADD, F7_FSUB, F7_FMUL, F7_FDIV: begin
            unique case (funct7)
              F7_FADD: dec_fp.fpu_op = FPU_ADD;
              F7_FSUB: dec_fp.fpu_op = FPU_SUB;
              F7_FMUL: dec_fp.fpu_op = FPU_MUL;
              default: dec_fp.fpu_op = FPU_DIV;
            endcase
            dec_fp.illegal = rm_illegal;
          end
          F7_FSQRT: begin
            dec_fp.fpu_op = FPU_SQRT;
            dec_fp.rs2_used = 1'b0;
            dec_fp.illegal = rm_illegal || (f_rs2 != '0);
          end
          F7_FSGNJ: begin
            dec_fp.fpu_op = od_fpu_op_e'(FPU_SGNJ + 5'(funct3[1:0]));
            dec_fp.illegal = (funct3 > 3'b010);
          end
          F7_FMINMAX: begin
            dec_fp.fpu_op = funct3[0] ? FPU_MAX : FPU_MIN;
            dec_fp.illegal = (funct3 > 3'b001);
          end
          F7_FCMP: begin  // FLE 000, FLT 001, FEQ 010: integer destination
            dec_fp.rd_class = RC_INT;
            unique case (funct3)
              3'b000: dec_fp.fpu_op = FPU_LE;
              3'b001: dec_fp.fpu_op = FPU_LT;
              default: dec_fp.fpu_op = FPU_EQ;
            endcase
            dec_fp.illegal = (funct3 > 3'b010);
          end
          F7_FCVT_W_S: begin  // FP source, integer destination
            dec_fp.fpu_op = f_rs2[0] ? FPU_CVT_WU_S : FPU_CVT_W_S;
            dec_fp.rs2_used = 1'b0;
            dec_fp.rd_class = RC_INT;
            dec_fp.illegal = rm_illegal || (f_rs2[4:1] != '0);
          end
          F7_FCVT_S_W: begin  // integer source, FP destination
            dec_fp.fpu_op = f_rs2[0] ? FPU_CVT_S_WU : FPU_CVT_S_W;
            dec_fp.rs2_used = 1'b0;
            dec_fp.rs1_class = RC_INT;
            dec_fp.illegal = rm_illegal || (f_rs2[4:1] != '0);
          end
          F7_FMV_X_W: begin  // FMV.X.W 000, FCLASS.S 001: integer destination
            dec_fp.fpu_op = funct3[0] ? FPU_CLASS : FPU_MV_X_W;
            dec_fp.rs2_used = 1'b0;
            dec_fp.rd_class = RC_INT;
            dec_fp.illegal = (funct3 > 3'b001) || (f_rs2 != '0);
          end
          F7_FMV_W_X: begin  // integer source, FP destination
            dec_fp.fpu_op = FPU_MV_W_X;
            dec_fp.rs2_used = 1'b0;
            dec_fp.rs1_class = RC_INT;
            dec_fp.illegal = (funct3 != 3'b000) || (f_rs2 != '0);
          end
          default: dec_fp.illegal = 1'b1;
        endcase
      end
    endcase
  end

  assign dec_int_o = dec_int;
  assign dec_sys_o = dec_sys;
  // FS = Off: every F instruction (C.FLW, C.FSW, C.FLWSP, C.FSWSP expand to FLW and FSW) traps.
  always_comb begin
    dec_fp_o = dec_fp;
    dec_fp_o.illegal = dec_fp.illegal || fp_off_i;
  end

  // f_rd is part of dflt_i; it is declared for symmetry of the field list only.
  logic unused_rd;
  assign unused_rd = ^f_rd;

endmodule
