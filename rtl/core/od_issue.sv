// od_issue: D-stage issue of the two decoded instructions into the two execution pipes.
// Combinational. d_instr_i[0] is the older. Pipe 0 takes LSU (with pointer accesses and the
// dual X/Y load), BRANCH, ALU, CSR, SYS, FLAG, AGU and every instruction that traps in D; pipe
// 1 takes ALU, MUL, DIV, MAC, SIMD, FLAG and FPU. Loop-unit instructions trap as illegal.
// Two instructions pair when one fits each pipe, neither issues alone, the younger neither
// reads nor writes a register (integer, FP, accumulator, static flag) the older writes, nor
// reads the flags of a register the older writes, and neither is blocked. A DIV
// pairs only as the older one; FDIV.S/FSQRT.S either way. If the older cannot issue, nothing
// issues. Scoreboard: a row is busy while an E1 or E2 instruction will write it with a result
// that an E1 consumer of the next cycle cannot take from forwarding: loads (both destinations
// of a dual load, FLW), MUL and ACC.EXT in E1; FPU instructions in E1 and E2 (their results
// are read in D during their W); CSR reads in E1 and E2; any flag for a CSR in E1 or E2. The
// dynamic flags of a register (read by a dynamic predicate or FGET through the flag register
// freg) follow the register: a GPR's flags are busy exactly when its row is, an accumulator's
// while a MAC-unit instruction writing it is in E1 (its flags come from the MAC unit at W).
// Pointers and accumulator values need no row. An FP instruction with rm = 7 waits while a
// CSR instruction on frm or fcsr is in E1, E2 or W (frm_busy_i), so frm is the one in program
// order; a reserved frm makes it illegal. A store issues only when a store-buffer entry is
// free counting a store in E1; FENCE and FENCE.I only when the store buffer is empty and E1
// holds no store. issue_count_o is 0 while E1 holds or a redirect flushes D in this cycle.
module od_issue
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic              clk_i,
  input  logic              rst_ni,
  // D stage
  input  od_decoded_t       d_instr_i [NUM_SLOTS],
  // pipeline control
  input  logic              e1_hold_i,    // E1 does not advance this cycle
  input  logic              flush_i,      // D is flushed this cycle
  // scoreboard sources: the instructions in E1 and the CSR instructions in E2
  input  od_decoded_t       e1_dec_i [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] e1_live_i,  // valid with no exception from D
  input  logic [NUM_SLOTS-1:0] e2_csr_i,   // CSR instruction in E2
  input  logic [4:0]        e2_csr_rd_i [NUM_SLOTS],  // its destination (0: none)
  input  logic              e2_fpu_wr_i,        // FPU instruction in E2 (pipe 1) writing rd
  input  od_reg_class_e     e2_fpu_rd_class_i,  // its destination class (FP or integer)
  input  logic [4:0]        e2_fpu_rd_i,        // its destination
  // F extension: dynamic rounding mode
  input  logic [2:0]        frm_i,        // frm
  input  logic              frm_busy_i,   // a CSR instruction on frm or fcsr is in E1, E2 or W
  // store buffer
  input  logic              e1_store_i,   // E1 holds a store not yet allocated
  input  logic              sb_empty_i,
  input  logic              sb_full_i,
  input  logic              sb_almost_full_i,
  // issue
  output logic [1:0]        issue_count_o,
  output logic [NUM_SLOTS-1:0] pipe_valid_o,  // pipe p receives an instruction
  output logic [NUM_SLOTS-1:0] pipe_sel_o,    // D instruction for pipe p (when pipe_valid_o[p])
  output logic              p1_older_o,       // pipe 1 holds the older (or only) instruction
  // traps detected in D
  output logic [NUM_SLOTS-1:0] d_exc_o,
  output od_exc_cause_e     d_cause_o [NUM_SLOTS],
  output logic [31:0]       d_tval_o  [NUM_SLOTS],
  // why the older instruction does not issue, for the event counters
  output logic              ev_empty_o,        // no instruction in D
  output logic              ev_load_use_o,     // an operand is a load result in E1
  output logic              ev_mul_use_o,      // an operand is a MUL or MAC-unit result in E1
  output logic              ev_other_dep_o,    // any other scoreboard or issue rule
  output logic              ev_sb_full_o,      // a store without a free store-buffer entry
  output logic              ev_pair_refused_o  // two in D, only the older issues
);

  // ------------------------------------------------------------------------------------------
  // Classification per D instruction
  // ------------------------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] supported;
  logic [NUM_SLOTS-1:0] fits0;
  logic [NUM_SLOTS-1:0] fits1;
  logic [NUM_SLOTS-1:0] alone;
  logic [NUM_SLOTS-1:0] is_store;
  logic [NUM_SLOTS-1:0] is_fence;
  logic [NUM_SLOTS-1:0] reads_sflags;
  logic [NUM_SLOTS-1:0] reads_freg;  // reads the dynamic flags of its flag register
  logic [NUM_SLOTS-1:0] dyn_rm;     // FP instruction that rounds with rm = 7 (frm)

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_class
    // The decoded struct carries the fields of every unit; issue reads the ones it checks.
    /* verilator lint_off UNUSEDSIGNAL */
    od_decoded_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    assign d = d_instr_i[i];

    always_comb begin
      unique case (d.unit)
        UNIT_ALU, UNIT_BRANCH, UNIT_MUL, UNIT_DIV, UNIT_CSR, UNIT_SYS, UNIT_LSU, UNIT_MAC,
        UNIT_SIMD, UNIT_FLAG, UNIT_AGU, UNIT_FPU:
        supported[i] = 1'b1;
        UNIT_LOOP: supported[i] = 1'b1;
        default: supported[i] = 1'b0;
      endcase
    end

    // Operations that round (the others use the rm field as a function code).
    assign dyn_rm[i] = (d.unit == UNIT_FPU) && (d.fp_rm == 3'b111) &&
                       (d.fpu_op inside {FPU_ADD, FPU_SUB, FPU_MUL, FPU_DIV, FPU_SQRT, FPU_MADD,
                                         FPU_MSUB, FPU_NMSUB, FPU_NMADD, FPU_CVT_W_S,
                                         FPU_CVT_WU_S, FPU_CVT_S_W, FPU_CVT_S_WU});

    // A cut instruction's bits are not used: CUT_PRED refetches it (D redirects to its pc),
    // CUT_LOOP is the hardware-loop set-up exception. Both issue alone in pipe 0.
    always_comb begin
      d_exc_o[i] = 1'b0;
      d_cause_o[i] = EXC_ILLEGAL;
      d_tval_o[i] = d.instr;
      if (d.cut == CUT_PRED) begin
        d_exc_o[i] = 1'b1;
      end else if (d.cut == CUT_LOOP) begin
        d_exc_o[i] = 1'b1;
        d_cause_o[i] = EXC_HWLOOP_SETUP;
        d_tval_o[i] = d.pc;
      end else if (d.fetch_fault) begin
        d_exc_o[i] = 1'b1;
        d_cause_o[i] = EXC_INSTR_ACCESS;
        d_tval_o[i] = d.pc;
      end else if (d.illegal || !supported[i] || (dyn_rm[i] && (frm_i > 3'd4))) begin
        d_exc_o[i] = 1'b1;
      end
    end

    assign fits0[i] = d_exc_o[i] || (d.unit inside {UNIT_ALU, UNIT_BRANCH, UNIT_LSU, UNIT_CSR,
                                                   UNIT_SYS, UNIT_FLAG, UNIT_AGU, UNIT_LOOP});
    assign fits1[i] = !d_exc_o[i] && (d.unit inside {UNIT_ALU, UNIT_MUL, UNIT_DIV, UNIT_MAC,
                                                    UNIT_SIMD, UNIT_FLAG, UNIT_FPU});
    assign alone[i] = d_exc_o[i] || d.issue_alone || (d.unit inside {UNIT_CSR, UNIT_SYS});
    assign is_store[i] = !d_exc_o[i] && (d.unit == UNIT_LSU) && d.mem_store;
    assign is_fence[i] = !d_exc_o[i] && (d.unit == UNIT_SYS) &&
                         (d.sys_op inside {SYS_FENCE, SYS_FENCE_I});
    // FAND, FOR, FXOR and FNOT read static flags; FSET, FCLR and compares read none.
    // SEL.B reads the lane mask f4..f7.
    assign reads_sflags[i] = (d.flags_rd && (d.unit == UNIT_FLAG) &&
                              (d.dsp_op.funct3 == 3'b010) && (d.dsp_op.sub <= 3'd3)) ||
                             (d.flags_rd && (d.unit == UNIT_SIMD)) ||
                             ((d.pred >= PRED_F0) && (d.pred <= PRED_F7));
    assign reads_freg[i] = ((d.pred >= PRED_Z) && (d.pred <= PRED_NV)) ||
                           (d.flags_rd && (d.unit == UNIT_FLAG) && (d.dsp_op.funct3 == 3'b011));
  end

  // ------------------------------------------------------------------------------------------
  // Scoreboard writers: E1 of both pipes, E2 of both pipes (CSR), the second destination in
  // E1, the FPU instruction in E2
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NumWr = 2 * NUM_SLOTS + 2;

  logic [NumWr-1:0]     wr_rd;
  od_reg_class_e        wr_rd_class [NumWr];
  logic [4:0]           wr_rd_addr  [NumWr];
  logic [NumWr-1:0]     wr_flags;
  logic [NumWr-1:0]     wr_is_load;   // the writer is a load in E1
  logic [NumWr-1:0]     wr_is_mul;    // the writer is a MUL or MAC-unit instruction in E1

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_sb_writers
    // Only the unit, destination and flag fields of the E1 instruction are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    od_decoded_t e;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        load;
    logic        csr;
    logic        late;
    assign e = e1_dec_i[p];
    assign load = (e.unit == UNIT_LSU) && !e.mem_store;
    assign csr = (e.unit == UNIT_CSR);
    assign late = load || csr || (e.unit inside {UNIT_MUL, UNIT_MAC, UNIT_FPU});
    assign wr_rd[p] = e1_live_i[p] && e.rd_we && late;
    assign wr_rd_class[p] = e.rd_class;
    assign wr_rd_addr[p] = e.rd;
    assign wr_rd[NUM_SLOTS+p] = e2_csr_i[p] && (e2_csr_rd_i[p] != 5'd0);
    assign wr_rd_class[NUM_SLOTS+p] = RC_INT;
    assign wr_rd_addr[NUM_SLOTS+p] = e2_csr_rd_i[p];
    assign wr_flags[p] = e1_live_i[p] && csr;
    assign wr_flags[NUM_SLOTS+p] = e2_csr_i[p];
    assign wr_is_load[p] = load;
    assign wr_is_load[NUM_SLOTS+p] = 1'b0;
    assign wr_is_mul[p] = (e.unit inside {UNIT_MUL, UNIT_MAC});
    assign wr_is_mul[NUM_SLOTS+p] = 1'b0;
  end

  assign wr_rd[2*NUM_SLOTS] = e1_live_i[0] && e1_dec_i[0].rd2_we;
  assign wr_rd_class[2*NUM_SLOTS] = RC_INT;
  assign wr_rd_addr[2*NUM_SLOTS] = e1_dec_i[0].rd2;
  assign wr_flags[2*NUM_SLOTS] = 1'b0;
  assign wr_is_load[2*NUM_SLOTS] = 1'b1;
  assign wr_is_mul[2*NUM_SLOTS] = 1'b0;

  assign wr_rd[2*NUM_SLOTS+1] = e2_fpu_wr_i;
  assign wr_rd_class[2*NUM_SLOTS+1] = e2_fpu_rd_class_i;
  assign wr_rd_addr[2*NUM_SLOTS+1] = e2_fpu_rd_i;
  assign wr_flags[2*NUM_SLOTS+1] = 1'b0;
  assign wr_is_load[2*NUM_SLOTS+1] = 1'b0;
  assign wr_is_mul[2*NUM_SLOTS+1] = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Scoreboard rows
  // ------------------------------------------------------------------------------------------
  logic [31:0]        busy_int;
  logic [31:0]        busy_fp;
  logic [NUM_ACC-1:0] busy_acc;
  logic               busy_flags;
  logic [NUM_ACC-1:0] busy_aflags;  // accumulator flags: a MAC-unit writer in E1
  logic [31:0]        busy_int_ld;  // rows busy because of a load (event counters only)
  logic [31:0]        busy_fp_ld;
  logic [31:0]        busy_int_mul;

  always_comb begin
    busy_int_ld = '0;
    busy_fp_ld = '0;
    busy_int_mul = '0;
    for (int unsigned w = 0; w < NumWr; w++) begin
      if (wr_rd[w] && wr_is_load[w] && (wr_rd_class[w] == RC_INT)) begin
        busy_int_ld[wr_rd_addr[w]] = 1'b1;
      end
      if (wr_rd[w] && wr_is_load[w] && (wr_rd_class[w] == RC_FP)) begin
        busy_fp_ld[wr_rd_addr[w]] = 1'b1;
      end
      if (wr_rd[w] && wr_is_mul[w] && (wr_rd_class[w] == RC_INT)) begin
        busy_int_mul[wr_rd_addr[w]] = 1'b1;
      end
    end
    busy_int_ld[0] = 1'b0;
    busy_int_mul[0] = 1'b0;
  end

  always_comb begin
    busy_int = '0;
    busy_fp = '0;
    busy_acc = '0;
    busy_flags = 1'b0;
    for (int unsigned w = 0; w < NumWr; w++) begin
      if (wr_rd[w] && (wr_rd_class[w] == RC_INT)) begin
        busy_int[wr_rd_addr[w]] = 1'b1;
      end
      if (wr_rd[w] && (wr_rd_class[w] == RC_FP)) begin
        busy_fp[wr_rd_addr[w]] = 1'b1;
      end
      if (wr_flags[w]) begin
        busy_flags = 1'b1;
      end
    end
    // x0 is never written.
    busy_int[0] = 1'b0;
  end

  for (genvar k = 0; k < NUM_ACC; k++) begin : gen_aflags_busy
    assign busy_aflags[k] =
        (e1_live_i[0] && e1_dec_i[0].acc_we && (e1_dec_i[0].acc_dst == 2'(k))) ||
        (e1_live_i[1] && e1_dec_i[1].acc_we && (e1_dec_i[1].acc_dst == 2'(k)));
  end

  function automatic logic reg_busy(input od_reg_class_e cls, input logic [4:0] addr,
                                    input logic [31:0] b_int, input logic [31:0] b_fp);
    unique case (cls)
      RC_INT: return b_int[addr];
      RC_FP: return b_fp[addr];
      default: return 1'b0;
    endcase
  endfunction

  // An instruction is blocked by the scoreboard, the store buffer or a fence.
  logic [NUM_SLOTS-1:0] blocked;
  logic                 blocked_sb;  // the older instruction: reasons for the event counters
  logic                 raw_ld;
  logic                 raw_mul;

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_block
    // Only the source operands and unit fields are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    od_decoded_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        sb_block;
    logic        fence_block;
    logic        raw;
    logic        frm_block;
    logic        freg_busy;
    assign d = d_instr_i[i];
    // x0's flags are constant and its row is never busy.
    assign freg_busy = d.freg_acc ? busy_aflags[d.freg[1:0]] : busy_int[d.freg];
    assign raw = (d.rs1_used && reg_busy(d.rs1_class, d.rs1, busy_int, busy_fp)) ||
                 (d.rs2_used && reg_busy(d.rs2_class, d.rs2, busy_int, busy_fp)) ||
                 (d.rs3_used && busy_fp[d.rs3]) ||
                 (d.acc_rd && busy_acc[d.acc_src]) ||
                 (reads_sflags[i] && busy_flags) ||
                 (reads_freg[i] && (busy_flags || freg_busy));
    assign sb_block = is_store[i] && (e1_store_i ? sb_almost_full_i : sb_full_i);
    assign fence_block = is_fence[i] && (!sb_empty_i || e1_store_i);
    // Checked before the exception: a reserved frm seen in D counts only once frm is settled.
    assign frm_block = dyn_rm[i] && frm_busy_i;
    assign blocked[i] = (!d_exc_o[i] && (raw || sb_block || fence_block)) || frm_block;
    if (i == 0) begin : gen_reason
      assign blocked_sb = !d_exc_o[i] && sb_block;
      assign raw_ld = !d_exc_o[i] &&
                      ((d.rs1_used && reg_busy(d.rs1_class, d.rs1, busy_int_ld, busy_fp_ld)) ||
                       (d.rs2_used && reg_busy(d.rs2_class, d.rs2, busy_int_ld, busy_fp_ld)) ||
                       (d.rs3_used && busy_fp_ld[d.rs3]));
      assign raw_mul = !d_exc_o[i] &&
                       ((d.rs1_used && reg_busy(d.rs1_class, d.rs1, busy_int_mul, '0)) ||
                        (d.rs2_used && reg_busy(d.rs2_class, d.rs2, busy_int_mul, '0)) ||
                        (d.acc_rd && busy_acc[d.acc_src]));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Dependences between the two D instructions
  // ------------------------------------------------------------------------------------------
  // Only the register fields are compared between the two instructions.
  /* verilator lint_off UNUSEDSIGNAL */
  od_decoded_t older;
  od_decoded_t younger;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        younger_div;
  logic        reads_older;
  logic        same_dest;

  assign older = d_instr_i[0];
  assign younger = d_instr_i[1];
  assign younger_div = !d_exc_o[1] && (younger.unit == UNIT_DIV);

  // Only the source fields of the consumer are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_reg(input od_decoded_t c, input od_reg_class_e cls,
                                     input logic [4:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    return (c.rs1_used && (c.rs1_class == cls) && (c.rs1 == addr)) ||
           (c.rs2_used && (c.rs2_class == cls) && (c.rs2 == addr)) ||
           (c.rs3_used && (cls == RC_FP) && (c.rs3 == addr));
  endfunction

  // The older writes the register whose flags the younger reads.
  // Only the destination fields of the producer and the flag register of the consumer are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic writes_freg(input od_decoded_t p, input od_decoded_t c);
    /* verilator lint_on UNUSEDSIGNAL */
    if (c.freg_acc) begin
      return p.acc_we && (p.acc_dst == c.freg[1:0]);
    end
    return (p.rd_we && (p.rd_class == RC_INT) && (p.rd == c.freg)) ||
           (p.rd2_we && (p.rd2 == c.freg));
  endfunction

  assign reads_older =
      (older.rd_we && reads_reg(younger, older.rd_class, older.rd)) ||
      (older.rd2_we && reads_reg(younger, RC_INT, older.rd2)) ||
      (older.acc_we && younger.acc_rd && (younger.acc_src == older.acc_dst)) ||
      (older.flag_we && reads_sflags[1]) || (reads_freg[1] && writes_freg(older, younger));

  assign same_dest =
      (older.rd_we && younger.rd_we && (older.rd_class == younger.rd_class) &&
       (older.rd == younger.rd)) ||
      (older.rd_we && younger.rd2_we && (older.rd_class == RC_INT) && (older.rd == younger.rd2)) ||
      (older.rd2_we && younger.rd_we && (younger.rd_class == RC_INT) &&
       (older.rd2 == younger.rd)) ||
      (older.rd2_we && younger.rd2_we && (older.rd2 == younger.rd2)) ||
      (older.acc_we && younger.acc_we && (older.acc_dst == younger.acc_dst)) ||
      (older.flag_we && younger.flag_we &&
       ((older.flag_dst == younger.flag_dst) || (older.flag_lanes && younger.flag_dst[2]) ||
        (younger.flag_lanes && older.flag_dst[2])));

  // ------------------------------------------------------------------------------------------
  // Pairing and steering
  // ------------------------------------------------------------------------------------------
  // The E1 stall and the squash of D are formed from flops (od_pipe_ctrl); the issue decision
  // is formed without them and they only gate the outputs. An E1 redirect of this cycle
  // does not reach issue: the E1 valid bits drop the instructions issued in its cycle.
  logic issue_older;
  logic pair_straight;  // older to pipe 0, younger to pipe 1
  logic pair_crossed;   // older to pipe 1, younger to pipe 0
  logic pair;
  logic go;             // D advances this cycle
  logic [1:0]           count_go;
  logic [NUM_SLOTS-1:0] pipe_valid_go;
  logic                 p1_older_go;

  assign go = !e1_hold_i && !flush_i;
  assign issue_older = older.valid && !blocked[0];
  assign pair_straight = fits0[0] && fits1[1];
  assign pair_crossed = fits1[0] && fits0[1];
  assign pair = issue_older && younger.valid && !alone[0] && !alone[1] &&
                (pair_straight || pair_crossed) && !reads_older && !same_dest &&
                !blocked[1] && !younger_div;

  always_comb begin
    pipe_valid_go = '0;
    pipe_sel_o = '0;
    p1_older_go = 1'b0;
    count_go = 2'd0;
    if (pair) begin
      count_go = 2'd2;
      pipe_valid_go = 2'b11;
      if (pair_straight) begin
        pipe_sel_o = 2'b10;
      end else begin
        pipe_sel_o = 2'b01;
        p1_older_go = 1'b1;
      end
    end else if (issue_older) begin
      count_go = 2'd1;
      if (fits0[0]) begin
        pipe_valid_go = 2'b01;
      end else begin
        pipe_valid_go = 2'b10;
        p1_older_go = 1'b1;
      end
    end
  end

  assign issue_count_o = go ? count_go : 2'd0;

  assign ev_empty_o = !older.valid;
  assign ev_sb_full_o = older.valid && blocked_sb;
  assign ev_load_use_o = older.valid && blocked[0] && raw_ld;
  assign ev_mul_use_o = older.valid && blocked[0] && raw_mul;
  assign ev_other_dep_o = older.valid && blocked[0];
  assign ev_pair_refused_o = issue_older && younger.valid && !pair;
  assign pipe_valid_o = go ? pipe_valid_go : '0;
  assign p1_older_o = go && p1_older_go;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // Every D instruction fits at least one pipe, and no more instructions issue than are valid.
  a_older_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!older.valid || fits0[0] || fits1[0]));
  a_younger_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!younger.valid || fits0[1] || fits1[1]));
  a_count_le_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_count_o <= 2'(older.valid) + 2'(younger.valid)));
`endif

endmodule
