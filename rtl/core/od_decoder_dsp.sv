// od_decoder_dsp: decode of the four custom opcodes of the DSP extension for od_decoder:
// custom-0 (MAC unit), custom-1 (packed SIMD and saturating ALU), custom-2 (branch file) and
// custom-3 (pointer loads and stores, pointer set-up, hardware loops, loop buffer), as tabled
// in the DSP extension chapter of the specification.
//
// ins_i is the 32-bit instruction; dflt_i carries the shared fields (dsp_op = {funct3, sub}).
// Each output is the decode of ins_i as if it belonged to that opcode; od_decoder selects one
// and applies the predicate in [31:28]. A reserved encoding or a non-zero must-be-zero field
// sets illegal. LP.SETUP: imm is the byte offset 2*n of the last body instruction from the
// set-up pc. freg_acc/freg name the flag register whose Z, N, V a dynamic predicate tests:
// the GPR or accumulator destination, else x[rs1 field]; FGET's is the register it reads.
// Combinational; no latency, no handshake.
module od_decoder_dsp
  import od_pkg::*;
(
  // instruction and shared defaults
  input  logic [31:0] ins_i,
  input  od_decoded_t dflt_i,
  // decode per custom opcode
  output od_decoded_t dec_mac_o,    // custom-0
  output od_decoded_t dec_simd_o,   // custom-1
  output od_decoded_t dec_flag_o,   // custom-2
  output od_decoded_t dec_agu_o     // custom-3
);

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
  localparam logic [2:0] ACC_SUB_RND = 3'd6;
  localparam logic [2:0] EXT_SUB_PAIR = 3'd2;  // ACC.EXT.P
  localparam logic [2:0] EXT_SUB_MULHRC = 3'd4;  // MULHR.WQ is sub 3
  localparam logic [2:0] MAC_F3_Q31 = 3'b100;  // Q31 x Q15
  localparam logic [2:0] MAC_F3_Q31_SAT = 3'b101;
  localparam logic [2:0] MAC_F3_DOT = 3'b110;  // dot products, SAD, Q31 x Q31
  localparam logic [2:0] MAC_F3_DOT_SAT = 3'b111;
  localparam logic [2:0] DOT_SUB_MULWW = 3'd6;
  localparam logic [2:0] DOT_SUB_MACWW = 3'd4;
  // xop (rd[4:2]) of the accumulator-destination forms: 0 the base table, 2 the rounded
  // Q31 x Q31 forms, 3 the exact-rule forms, 5 the ETSI forms; 1 and 4 are specified and not
  // built (illegal).
  localparam logic [2:0] XOP_BASE = 3'd0;
  localparam logic [2:0] XOP_WWR = 3'd2;
  localparam logic [2:0] XOP_EXACT = 3'd3;
  localparam logic [2:0] XOP_ETSI = 3'd5;  // funct3 001 sub 0..4
  localparam logic [2:0] ETSI_SUB_LMULT = 3'd4;
  localparam logic [2:0] SIMD_F3_H = 3'b000;
  localparam logic [2:0] SIMD_F3_B = 3'b001;
  localparam logic [2:0] SIMD_F3_SH_H = 3'b010;
  localparam logic [2:0] SIMD_F3_SH_B = 3'b011;
  localparam logic [2:0] SIMD_F3_W = 3'b100;
  localparam logic [2:0] SIMD_F3_CLIP = 3'b101;
  localparam logic [2:0] SIMD_SUB_ABS = 3'd4;
  localparam logic [2:0] SIMD_SUB_PACK = 3'd7;
  localparam logic [2:0] SIMD_SUB_ABSS_W = 3'd2;
  localparam logic [2:0] SIMD_SUB_CLS = 3'd4;
  localparam logic [2:0] SIMD_SUB_UNPK = 3'd5;
  localparam logic [2:0] SIMD_SUB_NARS_HB = 3'd6;
  localparam logic [2:0] SIMD_F3_HX = 3'b110;  // halfword exchange, halving, difference
  localparam logic [2:0] SIMD_SUB_HX_RSVD = 3'd7;
  localparam logic [2:0] FLAG_F3_CMP = 3'b000;
  localparam logic [2:0] FLAG_F3_CMPI = 3'b001;
  localparam logic [2:0] FLAG_F3_LOGIC = 3'b010;
  localparam logic [2:0] FLAG_F3_FGET = 3'b011;  // FGET: sub 0..2 GPR, 3..5 accumulator
  localparam logic [2:0] FLAG_SUB_FGET_ACC = 3'd3;
  localparam logic [2:0] FLAG_SUB_FGET_LAST = 3'd5;
  localparam logic [2:0] FLAG_F3_CMPL_B = 3'b100;  // lane compares into the mask f4..f7
  localparam logic [2:0] FLAG_F3_CMPL_H = 3'b101;
  localparam logic [4:0] FLAG_LANE_MASK = 5'd4;  // rd field of CMPL: the mask f4..f7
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
  localparam logic [4:0] PGET_FIELD_LAST = 5'd4;  // PGET field (rs2 field): p, m, b, l, mode
  localparam logic [2:0] LB_SUB_UNLOCK = 3'd1;

  // ------------------------------------------------------------------------------------------
  // Instruction fields
  // ------------------------------------------------------------------------------------------
  logic [4:0]  f_rd;
  logic [4:0]  f_rs1;
  logic [4:0]  f_rs2;
  logic [2:0]  funct3;
  logic [2:0]  sub;
  logic [31:0] imm_rs1;  // zero-extended rs1 field (ACC.EXT shift)
  logic [31:0] imm_rs2;  // zero-extended rs2 field (extension immediates)
  od_decoded_t dflt;
  logic [31:0] ins;

  assign ins = ins_i;
  assign dflt = dflt_i;
  assign f_rd = ins[11:7];
  assign f_rs1 = ins[19:15];
  assign f_rs2 = ins[24:20];
  assign funct3 = ins[14:12];
  assign sub = ins[27:25];
  assign imm_rs1 = {27'b0, f_rs1};
  assign imm_rs2 = {27'b0, f_rs2};

  // ------------------------------------------------------------------------------------------
  // custom-0: MAC unit (accumulator destination rd[1:0]; rd[4:2] is the xop field of the
  // multiply-accumulate families, 0 for the accumulator operations; ACC.EXT: GPR rd)
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_mac;
  logic [2:0]  xop;
  logic        xop_ok;  // the xop is defined for this funct3 and sub

  assign xop = f_rd[4:2];

  always_comb begin
    unique case (xop)
      XOP_BASE: xop_ok = 1'b1;
      XOP_EXACT: xop_ok = (funct3 != MAC_F3_ACC) && (funct3 != MAC_F3_EXT);
      XOP_WWR: xop_ok = ((funct3 == MAC_F3_DOT) || (funct3 == MAC_F3_DOT_SAT)) &&
                        (sub >= DOT_SUB_MACWW) && (sub <= DOT_SUB_MULWW);
      XOP_ETSI: xop_ok = (funct3 == MAC_F3_MAC_SAT) && (sub <= ETSI_SUB_LMULT);
      default: xop_ok = 1'b0;
    endcase
  end

  always_comb begin
    dec_mac = dflt;
    dec_mac.unit = UNIT_MAC;
    dec_mac.rd_we = 1'b1;
    dec_mac.freg_acc = 1'b1;  // flag register: the destination (ACC.EXT: GPR rd)
    dec_mac.freg = f_rd;
    dec_mac.rd_class = RC_ACC;
    dec_mac.acc_we = 1'b1;
    dec_mac.acc_dst = f_rd[1:0];
    dec_mac.acc_src = f_rd[1:0];
    dec_mac.dsp_op.xop = xop;
    dec_mac.illegal = !xop_ok;
    unique case (funct3)
      MAC_F3_MAC, MAC_F3_MAC_SAT: begin
        dec_mac.rs1_used = 1'b1;
        dec_mac.rs2_used = 1'b1;
        dec_mac.acc_rd = (xop == XOP_ETSI) ? (sub != ETSI_SUB_LMULT) :
                         (sub != MAC_SUB_MUL2_H) && (sub != MAC_SUB_MUL2_HQ);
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
          ACC_SUB_RND: begin  // shift in the rs2 field, rounding mode in rs1[1:0]
            dec_mac.acc_rd = 1'b1;
            dec_mac.imm = imm_rs2;
            dec_mac.illegal |= (f_rs1[4:2] != '0) || (f_rs1[1:0] == EXT_RND_RSVD);
          end
          default: dec_mac.illegal = 1'b1;
        endcase
      end
      MAC_F3_EXT: begin
        // GPR destination. ACC.EXT, ACC.EXT.P: rd = extract(acc[rs2[1:0]]) with the shift in
        // the rs1 field, rounding in rs2[4:3], saturation in rs2[2] and the result format in
        // sub; the pair form reads acc[rs2[1:0]] and the next one (rs2[0] = 0). MULHR.WQ,
        // MULHRC.WQ: rd = Q31 multiply-high of GPRs rs1 and rs2.
        dec_mac.rd_class = RC_INT;
        dec_mac.acc_we = 1'b0;
        dec_mac.freg_acc = 1'b0;
        dec_mac.dsp_op.xop = XOP_BASE;
        if (sub <= EXT_SUB_PAIR) begin
          dec_mac.acc_rd = 1'b1;
          dec_mac.acc_src = f_rs2[1:0];
          dec_mac.imm = imm_rs1;
          dec_mac.illegal = (f_rs2[4:3] == EXT_RND_RSVD) || ((sub == EXT_SUB_PAIR) && f_rs2[0]);
        end else begin
          dec_mac.rs1_used = 1'b1;
          dec_mac.rs2_used = 1'b1;
          // sub 5 (MULH.WQ) executes in the MAC unit but is not yet decoded (DSP extension
          // chapter, status of the extended custom-0 operations).
          dec_mac.illegal = (sub > EXT_SUB_MULHRC);
        end
      end
      MAC_F3_Q31, MAC_F3_Q31_SAT: begin  // every Q31 x Q15 form accumulates
        dec_mac.rs1_used = 1'b1;
        dec_mac.rs2_used = 1'b1;
        dec_mac.acc_rd = 1'b1;
      end
      MAC_F3_DOT, MAC_F3_DOT_SAT: begin  // MULWW.Q overwrites; sub 7 is reserved
        dec_mac.rs1_used = 1'b1;
        dec_mac.rs2_used = 1'b1;
        dec_mac.acc_rd = (sub != DOT_SUB_MULWW);
        dec_mac.illegal |= (sub > DOT_SUB_MULWW);
      end
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // custom-1: packed SIMD and saturating ALU (GPR rd, GPR rs1, GPR rs2 or a 5-bit immediate)
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_simd;

  always_comb begin
    dec_simd = dflt;
    dec_simd.unit = UNIT_SIMD;
    dec_simd.rd_we = 1'b1;
    dec_simd.freg = f_rd;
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
        // funct3 001 sub 7 is SEL.B: bytes of rs1 or rs2 under the lane mask f4..f7.
        if ((funct3 == SIMD_F3_B) && (sub == SIMD_SUB_PACK)) begin
          dec_simd.flags_rd = 1'b1;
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
        // ABSS.W, CLS and UNPK have no second operand; CLS and UNPK take their variant from
        // the rs2 field (CLS: 0 or 1, UNPK: 0..3).
        if (sub == SIMD_SUB_ABSS_W) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.illegal = (f_rs2 != '0);
        end
        if (sub == SIMD_SUB_CLS) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.illegal = (f_rs2[4:1] != '0);
        end
        if (sub == SIMD_SUB_UNPK) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.illegal = (f_rs2[4:2] != '0);
        end
      end
      SIMD_F3_CLIP: begin
        // CLIP.W .. SRARC.W: n = rs2 field; SRARI.H, SRARCI.H: n = rs2[3:0]; NARS.HB and
        // NARSU.HB read GPR rs2.
        if (sub < SIMD_SUB_NARS_HB) begin
          dec_simd.rs2_used = 1'b0;
          dec_simd.use_imm = 1'b1;
        end
        if (sub[2] && !sub[1]) begin
          dec_simd.illegal = f_rs2[4];
        end
      end
      SIMD_F3_HX: dec_simd.illegal = (sub == SIMD_SUB_HX_RSVD);
      default: ;  // SIMD_F3_BX: every sub is defined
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
    dec_flag.freg = f_rs1;  // flag register x[rs1 field]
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
      FLAG_F3_FGET: begin  // f[fd] = Z, N or V of x[rs1] (sub 0..2) or a[rs1[1:0]] (3..5)
        dec_flag.flags_rd = 1'b1;
        dec_flag.freg_acc = (sub >= FLAG_SUB_FGET_ACC);
        dec_flag.illegal |= (sub > FLAG_SUB_FGET_LAST) || (f_rs2 != '0) ||
                            ((sub >= FLAG_SUB_FGET_ACC) && (f_rs1[4:2] != '0));
      end
      FLAG_F3_CMPL_B, FLAG_F3_CMPL_H: begin  // f4..f7 = lane compares of rs1 and rs2
        dec_flag.rs1_used = 1'b1;
        dec_flag.rs2_used = 1'b1;
        dec_flag.flag_lanes = 1'b1;
        dec_flag.illegal = (f_rd != FLAG_LANE_MASK) || (sub == FLAG_COND_RSVD);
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
        dec_agu.freg = f_rd;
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
        dec_agu.freg = f_rd;
        dec_agu.illegal = sub[2] || f_rs1[4] || (f_rd == f_rs2);
      end
      AGU_F3_PCFG: begin
        dec_agu.unit = UNIT_AGU;
        if (sub <= PCFG_SUB_PMODE) begin  // PSET, MSET, BSET, LSET, PMODE of p[rd[2:0]]
          dec_agu.rs1_used = 1'b1;
          dec_agu.ptr_x = f_rd[2:0];
          dec_agu.freg = f_rs1;
          dec_agu.illegal = (f_rd[4:3] != '0) || (f_rs2 != '0);
        end else begin  // PGET rd = field rs2[2:0] of p[rs1[2:0]]
          dec_agu.rd_we = 1'b1;
          dec_agu.freg = f_rd;
          dec_agu.ptr_x = f_rs1[2:0];
          dec_agu.illegal = (sub != PCFG_SUB_PGET) || (f_rs1[4:3] != '0) ||
                            (f_rs2 > PGET_FIELD_LAST);
        end
      end
      AGU_F3_LPSETUP: begin  // end offset n in [27:20] (halfwords), count in GPR rs1
        dec_agu.unit = UNIT_LOOP;
        dec_agu.rs1_used = 1'b1;
        dec_agu.hwloop_idx = f_rd[0];
        dec_agu.freg = f_rs1;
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

  assign dec_mac_o = dec_mac;
  assign dec_simd_o = dec_simd;
  assign dec_flag_o = dec_flag;
  assign dec_agu_o = dec_agu;

  // The opcode and the predicate are decoded by od_decoder.
  logic unused_ins;
  assign unused_ins = ^{ins[31:28], ins[6:0]};

endmodule
