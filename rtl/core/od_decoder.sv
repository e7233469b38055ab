// od_decoder: full decode of one instruction in D into od_pkg::od_decoded_t.
//
// Expands C (od_rvc_expander, F compressed loads and stores included); od_decoder_base
// decodes RV32I, M, F, Zicsr, fences and the privileged instructions, od_decoder_dsp the four
// custom opcodes of the DSP extension. Anything else, a reserved predicate (15), a reserved FP
// rounding mode (5, 6) or a non-zero must-be-zero field is illegal. CSR address legality is
// checked by the CSR file, not here.
// Conventions of the decoded fields:
// - rs1, rs2, rs3 and rd always hold the raw instruction fields (of the expansion for a 16-bit
//   instruction); the *_used and *_we flags and the classes say which are register operands.
// - Accumulator writes set acc_we/acc_dst and also rd_we with rd_class = RC_ACC (rd = acc
//   index). acc_rd/acc_src name an accumulator read; an accumulating operation reads its own
//   destination (acc_src = acc_dst), ACC.ADD reads acc_src = rs1[1:0] and also acc_dst.
// - PLXY: amode gives the X post-modify (sub[0]); the Y post-modify is dsp_op.sub[1].
// - An illegal instruction or a fetch fault has unit = UNIT_NONE, pred = PRED_ALWAYS, no
//   register or flag reads or writes, and issues alone in slot 0 (it traps at W). With a
//   fetch fault, illegal is 0 (the access fault has priority).
// Combinational; no latency, no handshake.
module od_decoder
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic            clk_i,
  input  logic            rst_ni,
  // instruction from the align unit
  input  od_fetch_instr_t instr_i,
  input  logic            fp_off_i,  // mstatus.FS = Off: F instructions are illegal
  // decoded instruction to issue
  output od_decoded_t     dec_o
);

  // ------------------------------------------------------------------------------------------
  // Compressed expansion and instruction fields
  // ------------------------------------------------------------------------------------------
  logic [31:0] rvc_instr;
  logic        rvc_illegal;

  od_rvc_expander u_rvc_expander (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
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
  logic [2:0]  sub;

  assign ins = instr_i.compressed ? rvc_instr : instr_i.instr;
  assign opcode = od_opcode_e'(ins[6:0]);
  assign f_rd = ins[11:7];
  assign f_rs1 = ins[19:15];
  assign f_rs2 = ins[24:20];
  assign funct3 = ins[14:12];
  assign sub = ins[27:25];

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
    dflt.dsp_op = '{xop: 3'd0, funct3: funct3, sub: sub};
    dflt.pred = PRED_ALWAYS;
  end

  // ------------------------------------------------------------------------------------------
  // Group decoders
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_int;
  od_decoded_t dec_sys;
  od_decoded_t dec_fp;
  od_decoded_t dec_mac;
  od_decoded_t dec_simd;
  od_decoded_t dec_flag;
  od_decoded_t dec_agu;

  od_decoder_base u_base (
    .ins_i     (ins),
    .dflt_i    (dflt),
    .fp_off_i  (fp_off_i),
    .dec_int_o (dec_int),
    .dec_sys_o (dec_sys),
    .dec_fp_o  (dec_fp)
  );

  od_decoder_dsp u_dsp (
    .ins_i      (ins),
    .dflt_i     (dflt),
    .dec_mac_o  (dec_mac),
    .dec_simd_o (dec_simd),
    .dec_flag_o (dec_flag),
    .dec_agu_o  (dec_agu)
  );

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
  logic traps;      // the decoded instruction traps in D
  logic in_known;   // the instruction is known
  logic out_known;  // the decoded instruction is known

  assign no_effect = (dec_o.unit == UNIT_NONE) && !dec_o.rd_we && !dec_o.acc_we &&
                     !dec_o.flag_we && !dec_o.mem_store;
  assign traps = dec_o.illegal || dec_o.fetch_fault || (dec_o.cut != CUT_NONE);
  assign in_known = !$isunknown(instr_i);
  assign out_known = !$isunknown(dec_o);

  // Outputs are known for a known valid instruction.
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(instr_i.valid && in_known) || out_known));
  // Every valid instruction can issue somewhere; issue-alone ones only in slot 0.
  a_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!instr_i.valid || dec_o.slot0_ok || dec_o.slot1_ok));
  a_alone_slot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(instr_i.valid && dec_o.issue_alone) || (dec_o.slot0_ok && !dec_o.slot1_ok)));
  // x0 is never a destination; a second destination only on the dual load.
  a_no_x0_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(instr_i.valid && dec_o.rd_we && (dec_o.rd_class == RC_INT) && (dec_o.rd == '0))));
  a_rd2_dual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(instr_i.valid && dec_o.rd2_we) || dec_o.mem_dual));
  // The base ISA is never predicated; a trapping instruction has no effects, a legal one a unit.
  a_base_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!instr_i.valid || is_ext || (dec_o.pred == PRED_ALWAYS)));
  a_trap_no_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(instr_i.valid && traps) || no_effect));
  a_legal_has_unit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!instr_i.valid || traps || (dec_o.unit != UNIT_NONE)));
  // An invalid slot issues nowhere and does not trap.
  a_invalid_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (instr_i.valid || (!dec_o.slot0_ok && !dec_o.slot1_ok && !dec_o.illegal)));
`endif

endmodule
