// od_decoder: full decode of one instruction in D into od_pkg::od_decoded_t.
//
// Decodes RV32I, M, F (single precision), C (through od_rvc_expander, including the F
// compressed loads and stores), Zicsr, FENCE, FENCE.I, ECALL, EBREAK, MRET, WFI and the four
// custom opcodes of the DSP extension as tabled in the programmer's model. Anything else,
// a reserved predicate (15), a reserved FP rounding mode (5, 6) or a non-zero must-be-zero
// field is illegal. CSR address legality is checked by the CSR file, not here.
//
// Conventions of the decoded fields:
// - rs1, rs2, rs3 and rd always hold the raw instruction fields (of the expansion for a 16-bit
//   instruction); the *_used and *_we flags and the classes say which are register operands.
// - Accumulator writes set acc_we/acc_dst and also rd_we with rd_class = RC_ACC (rd = acc
//   index). acc_rd/acc_src name an accumulator read; an accumulating operation reads its own
//   destination (acc_src = acc_dst), ACC.ADD reads acc_src = rs1[1:0] and also acc_dst.
// - PLXY: amode gives the X post-modify (sub[0]); the Y post-modify is dsp_op.sub[1].
// - LP.SETUP: imm is the byte offset 2*n of the last body instruction from the set-up pc.
// - An illegal instruction or a fetch fault has unit = UNIT_NONE, pred = PRED_ALWAYS, no
//   register or flag reads or writes, and issues alone in slot 0 (it traps at W). With a
//   fetch fault, illegal is 0 (the access fault has priority).
// Combinational; no latency, no handshake.
module od_decoder
  import od_pkg::*;
(
  // instruction from the align unit
  input  od_fetch_instr_t instr_i,
  // decoded instruction to issue
  output od_decoded_t     dec_o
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

  // DSP-extension function fields.
  localparam logic [2:0] MAC_F3_MAC = 3'b000;
  localparam logic [2:0] MAC_F3_MAC_SAT = 3'b001;
  localparam logic [2:0] MAC_F3_ACC = 3'b010;
  localparam logic [2:0] MAC_F3_EXT = 3'b011;
  localparam logic [2:0] MAC_SUB_MUL2_H = 3'd2;
  localparam logic [2:0] MAC_SUB_MUL2_HQ = 3'd5;
  localparam logic [2:0] ACC_SUB_CLR = 3'd0;
  localparam logic [2:0] ACC_SUB_WLO = 3'd1;
  localparam logic [2:0] ACC_SUB_WHI = 3'd2;
  localparam logic [2:0] ACC_SUB_SRA = 3'd3;
  localparam logic [2:0] ACC_SUB_SLL = 3'd4;
  localparam logic [2:0] ACC_SUB_ADD = 3'd5;
  localparam logic [1:0] EXT_RND_RSVD = 2'b11;
  localparam logic [2:0] SIMD_F3_H = 3'b000;
  localparam logic [2:0] SIMD_F3_B = 3'b001;
  localparam logic [2:0] SIMD_F3_SH_H = 3'b010;
  localparam logic [2:0] SIMD_F3_SH_B = 3'b011;
  localparam logic [2:0] SIMD_F3_W = 3'b100;
  localparam logic [2:0] SIMD_F3_CLIP = 3'b101;
  localparam logic [2:0] SIMD_SUB_ABS = 3'd4;
  localparam logic [2:0] SIMD_SUB_PACK = 3'd7;
  localparam logic [2:0] SIMD_SUB_ABSS_W = 3'd2;
  localparam logic [2:0] FLAG_F3_CMP = 3'b000;
  localparam logic [2:0] FLAG_F3_CMPI = 3'b001;
  localparam logic [2:0] FLAG_F3_LOGIC = 3'b010;
  localparam logic [2:0] FLAG_COND_TST = 3'd6;
  localparam logic [2:0] FLAG_COND_RSVD = 3'd7;
  localparam logic [2:0] FLAG_SUB_FNOT = 3'd3;
  localparam logic [2:0] FLAG_SUB_FCLR = 3'd5;
  localparam logic [2:0] AGU_F3_PLW = 3'b000;
  localparam logic [2:0] AGU_F3_PLH = 3'b001;
  localparam logic [2:0] AGU_F3_PSW = 3'b010;
  localparam logic [2:0] AGU_F3_PSH = 3'b011;
  localparam logic [2:0] AGU_F3_PLXY = 3'b100;
  localparam logic [2:0] AGU_F3_PCFG = 3'b101;
  localparam logic [2:0] AGU_F3_LPSETUP = 3'b110;
  localparam logic [2:0] AGU_F3_LB = 3'b111;
  localparam logic [2:0] PLD_AMODE_IDX = 3'd3;  // highest pointer-load address mode
  localparam logic [2:0] PST_AMODE_PRE = 3'd2;  // highest pointer-store address mode
  localparam logic [2:0] PCFG_SUB_PMODE = 3'd4;  // PSET..PMODE write a pointer field
  localparam logic [2:0] PCFG_SUB_PGET = 3'd5;
  localparam logic [2:0] LB_SUB_UNLOCK = 3'd1;

  // ------------------------------------------------------------------------------------------
  // Compressed expansion and instruction fields
  // ------------------------------------------------------------------------------------------
  logic [31:0] rvc_instr;
  logic        rvc_illegal;

  od_rvc_expander u_rvc_expander (
    .instr_i  (instr_i.instr[15:0]),
    .instr_o  (rvc_instr),
    .illegal_o(rvc_illegal)
  );

  logic [31:0] ins;  // the 32-bit instruction decoded (expansion of a 16-bit one)
  od_opcode_e  opcode;
  logic [4:0]  f_rd;
  logic [4:0]  f_rs1;
  logic [4:0]  f_rs2;
  logic [2:0]  funct3;
  logic [6:0]  funct7;
  logic [2:0]  sub;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] imm_rs1;  // zero-extended rs1 field (CSR immediate, ACC.EXT shift)
  logic [31:0] imm_rs2;  // zero-extended rs2 field (extension immediates)

  assign ins = instr_i.compressed ? rvc_instr : instr_i.instr;
  assign opcode = od_opcode_e'(ins[6:0]);
  assign f_rd = ins[11:7];
  assign f_rs1 = ins[19:15];
  assign f_rs2 = ins[24:20];
  assign funct3 = ins[14:12];
  assign funct7 = ins[31:25];
  assign sub = ins[27:25];
  assign imm_i = {{20{ins[31]}}, ins[31:20]};
  assign imm_s = {{20{ins[31]}}, ins[31:25], ins[11:7]};
  assign imm_b = {{19{ins[31]}}, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0};
  assign imm_u = {ins[31:12], 12'h000};
  assign imm_j = {{11{ins[31]}}, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0};
  assign imm_rs1 = {27'b0, f_rs1};
  assign imm_rs2 = {27'b0, f_rs2};

  // Defaults shared by every group: raw register fields, integer classes, no unit, no reads,
  // no writes, not illegal.
  od_decoded_t dflt;

  always_comb begin
    dflt = '0;
    dflt.pc = instr_i.pc;
    dflt.instr = instr_i.compressed ? {16'h0000, instr_i.instr[15:0]} : instr_i.instr;
    dflt.compressed = instr_i.compressed;
    dflt.fetch_fault = instr_i.fetch_fault;
    dflt.cut = instr_i.cut;
    dflt.pred_taken = instr_i.pred_taken;
    dflt.pred_target = instr_i.pred_target;
    dflt.unit = UNIT_NONE;
    dflt.rs1 = f_rs1;
    dflt.rs2 = f_rs2;
    dflt.rs3 = ins[31:27];
    dflt.rd = f_rd;
    dflt.rs1_class = RC_INT;
    dflt.rs2_class = RC_INT;
    dflt.rd_class = RC_INT;
    dflt.rd2 = f_rs2;
    dflt.alu_op = ALU_ADD;
    dflt.br_op = BR_BEQ;
    dflt.mul_op = MUL_MUL;
    dflt.div_op = DIV_DIV;
    dflt.mem_size = MEM_W;
    dflt.amode = AMODE_BASE_IMM;
    dflt.csr_op = CSR_RW;
    dflt.csr_addr = ins[31:20];
    dflt.sys_op = SYS_ECALL;
    dflt.fpu_op = FPU_ADD;
    dflt.fp_rm = funct3;
    dflt.dsp_op = {funct3, sub};
    dflt.pred = PRED_ALWAYS;
  end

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

  // ------------------------------------------------------------------------------------------
  // custom-0: MAC unit (accumulator destination rd[1:0], rd[4:2] = 0, except ACC.EXT)
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_mac;

  always_comb begin
    dec_mac = dflt;
    dec_mac.unit = UNIT_MAC;
    dec_mac.dflags_we = 1'b1;
    dec_mac.rd_we = 1'b1;
    dec_mac.rd_class = RC_ACC;
    dec_mac.acc_we = 1'b1;
    dec_mac.acc_dst = f_rd[1:0];
    dec_mac.acc_src = f_rd[1:0];
    dec_mac.illegal = (f_rd[4:2] != '0);
    unique case (funct3)
      MAC_F3_MAC, MAC_F3_MAC_SAT: begin
        dec_mac.rs1_used = 1'b1;
        dec_mac.rs2_used = 1'b1;
        dec_mac.acc_rd = (sub != MAC_SUB_MUL2_H) && (sub != MAC_SUB_MUL2_HQ);
      end
      MAC_F3_ACC: begin
        unique case (sub)
          ACC_SUB_CLR: dec_mac.illegal |= (f_rs1 != '0) || (f_rs2 != '0);
          ACC_SUB_WLO, ACC_SUB_WHI: begin
            dec_mac.rs1_used = 1'b1;
            dec_mac.acc_rd = (sub == ACC_SUB_WHI);
            dec_mac.illegal |= (f_rs2 != '0);
          end
          ACC_SUB_SRA, ACC_SUB_SLL: begin
            dec_mac.acc_rd = 1'b1;
            dec_mac.imm = imm_rs2;
            dec_mac.illegal |= (f_rs1 != '0);
          end
          ACC_SUB_ADD: begin
            dec_mac.acc_rd = 1'b1;
            dec_mac.acc_src = f_rs1[1:0];
            dec_mac.illegal |= (f_rs1[4:2] != '0) || (f_rs2 != '0);
          end
          default: dec_mac.illegal = 1'b1;
        endcase
      end
      MAC_F3_EXT: begin
        // GPR rd = extract(acc[rs2[1:0]]): shift in the rs1 field, rounding in rs2[4:3],
        // saturation in rs2[2], result format in sub.
        dec_mac.rd_class = RC_INT;
        dec_mac.acc_we = 1'b0;
        dec_mac.acc_rd = 1'b1;
        dec_mac.acc_src = f_rs2[1:0];
        dec_mac.imm = imm_rs1;
        dec_mac.illegal = (sub > 3'd1) || (f_rs2[4:3] == EXT_RND_RSVD);
      end
      default: dec_mac.illegal = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // custom-1: packed SIMD and saturating ALU (GPR rd, GPR rs1, GPR rs2 or a 5-bit immediate)
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_simd;

  always_comb begin
    dec_simd = dflt;
    dec_simd.unit = UNIT_SIMD;
    dec_simd.dflags_we = 1'b1;
    dec_simd.rd_we = 1'b1;
    dec_simd.rs1_used = 1'b1;
    dec_simd.rs2_used = 1'b1;
    dec_simd.imm = imm_rs2;
    unique case (funct3)
      SIMD_F3_H, SIMD_F3_B: begin
        // ABS has no second operand; there is no PACK.B.
        if (sub == SIMD_SUB_ABS) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.illegal = (f_rs2 != '0);
        end
        if ((funct3 == SIMD_F3_B) && (sub == SIMD_SUB_PACK)) begin
          dec_simd.illegal = 1'b1;
        end
      end
      SIMD_F3_SH_H, SIMD_F3_SH_B: begin
        // sub[2] selects the immediate shift amount: 4 bits per halfword, 3 per byte.
        if (sub[2]) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.use_imm = 1'b1;
          dec_simd.illegal = (funct3 == SIMD_F3_SH_H) ? f_rs2[4] : (f_rs2[4:3] != '0);
        end
      end
      SIMD_F3_W: begin
        if (sub == SIMD_SUB_ABSS_W) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.illegal = (f_rs2 != '0);
        end
        if (sub[2]) begin
          dec_simd.illegal = 1'b1;
        end
      end
      SIMD_F3_CLIP: begin  // n = rs2 field
        dec_simd.rs2_used = 1'b0;
        dec_simd.use_imm = 1'b1;
        dec_simd.illegal = sub[2];
      end
      default: dec_simd.illegal = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // custom-2: branch file (static flag destination rd[2:0], rd[4:3] = 0)
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_flag;

  always_comb begin
    dec_flag = dflt;
    dec_flag.unit = UNIT_FLAG;
    dec_flag.flag_we = 1'b1;
    dec_flag.flag_dst = f_rd[2:0];
    dec_flag.illegal = (f_rd[4:3] != '0);
    unique case (funct3)
      FLAG_F3_CMP: begin
        dec_flag.rs1_used = 1'b1;
        dec_flag.rs2_used = 1'b1;
        dec_flag.illegal |= (sub == FLAG_COND_RSVD);
      end
      FLAG_F3_CMPI: begin  // 5-bit immediate: sign-extended, zero-extended for TST
        dec_flag.rs1_used = 1'b1;
        dec_flag.use_imm = 1'b1;
        dec_flag.imm = (sub == FLAG_COND_TST) ? imm_rs2 : {{27{f_rs2[4]}}, f_rs2};
        dec_flag.illegal |= (sub == FLAG_COND_RSVD);
      end
      FLAG_F3_LOGIC: begin
        // FAND, FOR, FXOR read f[rs1[2:0]] and f[rs2[2:0]]; FNOT reads f[rs1[2:0]];
        // FSET and FCLR read nothing.
        dec_flag.flags_rd = (sub <= FLAG_SUB_FNOT);
        if (sub < FLAG_SUB_FNOT) begin
          dec_flag.illegal |= (f_rs1[4:3] != '0) || (f_rs2[4:3] != '0);
        end else if (sub == FLAG_SUB_FNOT) begin
          dec_flag.illegal |= (f_rs1[4:3] != '0) || (f_rs2 != '0);
        end else if (sub <= FLAG_SUB_FCLR) begin
          dec_flag.illegal |= (f_rs1 != '0) || (f_rs2 != '0);
        end else begin
          dec_flag.illegal = 1'b1;
        end
      end
      default: dec_flag.illegal = 1'b1;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // custom-3: pointer loads and stores, dual X/Y load, pointer set-up, loops, loop buffer
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_agu;

  always_comb begin
    dec_agu = dflt;
    unique case (funct3)
      AGU_F3_PLW, AGU_F3_PLH: begin  // pointer in rs1[2:0]; amode 3 indexes with GPR rs2
        dec_agu.unit = UNIT_LSU;
        dec_agu.mem_size = (funct3 == AGU_F3_PLH) ? MEM_H : MEM_W;
        dec_agu.ptr_x = f_rs1[2:0];
        dec_agu.amode = od_amode_e'({1'b0, sub[1:0]} + 3'd1);
        dec_agu.rd_we = 1'b1;
        dec_agu.dflags_we = 1'b1;
        dec_agu.rs2_used = (sub == PLD_AMODE_IDX);
        dec_agu.illegal = (sub > PLD_AMODE_IDX) || (f_rs1[4:3] != '0) ||
                          ((sub != PLD_AMODE_IDX) && (f_rs2 != '0));
      end
      AGU_F3_PSW, AGU_F3_PSH: begin  // pointer in rd[2:0], data in GPR rs2
        dec_agu.unit = UNIT_LSU;
        dec_agu.mem_size = (funct3 == AGU_F3_PSH) ? MEM_H : MEM_W;
        dec_agu.mem_store = 1'b1;
        dec_agu.ptr_x = f_rd[2:0];
        dec_agu.amode = od_amode_e'({1'b0, sub[1:0]} + 3'd1);
        dec_agu.rs2_used = 1'b1;
        dec_agu.illegal = (sub > PST_AMODE_PRE) || (f_rd[4:3] != '0) || (f_rs1 != '0);
      end
      AGU_F3_PLXY: begin  // X via p[rs1[1:0]] into rd, Y via p[4 + rs1[3:2]] into rs2 field
        dec_agu.unit = UNIT_LSU;
        dec_agu.mem_size = MEM_W;
        dec_agu.mem_dual = 1'b1;
        dec_agu.ptr_x = {1'b0, f_rs1[1:0]};
        dec_agu.ptr_y = {1'b1, f_rs1[3:2]};
        dec_agu.amode = sub[0] ? AMODE_PTR_POST : AMODE_PTR;
        dec_agu.rd_we = 1'b1;
        dec_agu.rd2_we = 1'b1;
        dec_agu.dflags_we = 1'b1;
        dec_agu.illegal = sub[2] || f_rs1[4] || (f_rd == f_rs2);
      end
      AGU_F3_PCFG: begin
        dec_agu.unit = UNIT_AGU;
        if (sub <= PCFG_SUB_PMODE) begin  // PSET, MSET, BSET, LSET, PMODE of p[rd[2:0]]
          dec_agu.rs1_used = 1'b1;
          dec_agu.ptr_x = f_rd[2:0];
          dec_agu.illegal = (f_rd[4:3] != '0) || (f_rs2 != '0);
        end else begin  // PGET rd = p[rs1[2:0]]
          dec_agu.rd_we = 1'b1;
          dec_agu.dflags_we = 1'b1;
          dec_agu.ptr_x = f_rs1[2:0];
          dec_agu.illegal = (sub != PCFG_SUB_PGET) || (f_rs1[4:3] != '0) || (f_rs2 != '0);
        end
      end
      AGU_F3_LPSETUP: begin  // end offset n in [27:20] (halfwords), count in GPR rs1
        dec_agu.unit = UNIT_LOOP;
        dec_agu.rs1_used = 1'b1;
        dec_agu.hwloop_idx = f_rd[0];
        dec_agu.imm = {23'b0, ins[27:20], 1'b0};
        dec_agu.illegal = (f_rd[4:1] != '0);
      end
      AGU_F3_LB: begin  // LB.LOCK, LB.UNLOCK
        dec_agu.unit = UNIT_LOOP;
        dec_agu.illegal = (sub > LB_SUB_UNLOCK) || (f_rd != '0) || (f_rs1 != '0) ||
                          (f_rs2 != '0);
      end
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Group select, predicate, slot rules and the illegal/fault override
  // ------------------------------------------------------------------------------------------
  od_decoded_t sel;
  logic        is_ext;

  always_comb begin
    is_ext = 1'b0;
    unique case (opcode)
      OPC_LUI, OPC_AUIPC, OPC_JAL, OPC_JALR, OPC_BRANCH, OPC_LOAD, OPC_STORE, OPC_OP_IMM,
      OPC_OP: sel = dec_int;
      OPC_MISC_MEM, OPC_SYSTEM: sel = dec_sys;
      OPC_LOAD_FP, OPC_STORE_FP, OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD,
      OPC_OP_FP: sel = dec_fp;
      OPC_CUSTOM0: begin
        sel = dec_mac;
        is_ext = 1'b1;
      end
      OPC_CUSTOM1: begin
        sel = dec_simd;
        is_ext = 1'b1;
      end
      OPC_CUSTOM2: begin
        sel = dec_flag;
        is_ext = 1'b1;
      end
      OPC_CUSTOM3: begin
        sel = dec_agu;
        is_ext = 1'b1;
      end
      default: begin
        sel = dflt;
        sel.illegal = 1'b1;
      end
    endcase
  end

  od_decoded_t fin;
  logic        trap_in_d;  // illegal encoding or fetch fault: issues alone and traps at W

  always_comb begin
    fin = sel;
    fin.valid = instr_i.valid;
    if (is_ext) begin
      fin.pred = od_pred_e'(ins[31:28]);
    end
    // A fetch fault takes priority over an illegal encoding: the bits were not fetched.
    fin.illegal = instr_i.valid && !instr_i.fetch_fault &&
                  (sel.illegal || (instr_i.compressed && rvc_illegal) ||
                   (fin.pred == PRED_RSVD));
    fin.flags_rd = sel.flags_rd || (fin.pred != PRED_ALWAYS);
    // x0 is never written
    fin.rd_we = sel.rd_we && !((sel.rd_class == RC_INT) && (sel.rd == '0));
    fin.rd2_we = sel.rd2_we && (sel.rd2 != '0);

    trap_in_d = fin.illegal || instr_i.fetch_fault || (instr_i.cut != CUT_NONE);
    if (trap_in_d || !instr_i.valid) begin
      fin.unit = UNIT_NONE;
      fin.pred = PRED_ALWAYS;
      fin.rs1_used = 1'b0;
      fin.rs2_used = 1'b0;
      fin.rs3_used = 1'b0;
      fin.use_imm = 1'b0;
      fin.use_pc = 1'b0;
      fin.rd_we = 1'b0;
      fin.rd2_we = 1'b0;
      fin.mem_store = 1'b0;
      fin.mem_dual = 1'b0;
      fin.acc_rd = 1'b0;
      fin.acc_we = 1'b0;
      fin.flag_we = 1'b0;
      fin.dflags_we = 1'b0;
      fin.flags_rd = 1'b0;
    end

    // Slot 0: LSU, BRANCH, ALU, CSR, SYS, FLAG, AGU, LOOP. Slot 1: ALU, MUL, DIV, MAC, SIMD,
    // FLAG, FPU. CSR and SYS issue alone.
    fin.slot0_ok = fin.unit inside {UNIT_LSU, UNIT_BRANCH, UNIT_ALU, UNIT_CSR, UNIT_SYS,
                                    UNIT_FLAG, UNIT_AGU, UNIT_LOOP};
    fin.slot1_ok = fin.unit inside {UNIT_ALU, UNIT_MUL, UNIT_DIV, UNIT_MAC, UNIT_SIMD,
                                    UNIT_FLAG, UNIT_FPU};
    fin.issue_alone = fin.unit inside {UNIT_CSR, UNIT_SYS};
    if (trap_in_d && instr_i.valid) begin
      fin.slot0_ok = 1'b1;
      fin.issue_alone = 1'b1;
    end
  end

  assign dec_o = fin;

`ifdef OD_ASSERT_ON
  logic no_effect;  // no unit, no architectural write

  assign no_effect = (dec_o.unit == UNIT_NONE) && !dec_o.rd_we && !dec_o.acc_we &&
                     !dec_o.flag_we && !dec_o.mem_store;

  always_comb begin
    if (instr_i.valid) begin
      // Outputs are known for a known instruction.
      if (!$isunknown(instr_i)) begin
        a_known : assert (!$isunknown(dec_o));
      end
      // Every valid instruction can issue somewhere; issue-alone ones only in slot 0.
      a_has_slot : assert (dec_o.slot0_ok || dec_o.slot1_ok);
      a_alone_slot0 : assert (!dec_o.issue_alone || (dec_o.slot0_ok && !dec_o.slot1_ok));
      // x0 is never a destination; a second destination only on the dual load.
      a_no_x0_write : assert (!(dec_o.rd_we && (dec_o.rd_class == RC_INT) && (dec_o.rd == '0)));
      a_rd2_dual : assert (!dec_o.rd2_we || dec_o.mem_dual);
      // The base ISA is never predicated; a trapping instruction has no effects.
      a_base_pred : assert (is_ext || (dec_o.pred == PRED_ALWAYS));
      a_trap_no_effect :
      assert (!(dec_o.illegal || dec_o.fetch_fault || (dec_o.cut != CUT_NONE)) || no_effect);
      a_legal_has_unit :
      assert (dec_o.illegal || dec_o.fetch_fault || (dec_o.cut != CUT_NONE) ||
                                 (dec_o.unit != UNIT_NONE));
    end else begin
      a_invalid_idle : assert (!dec_o.slot0_ok && !dec_o.slot1_ok && !dec_o.illegal);
    end
  end
`endif

endmodule
