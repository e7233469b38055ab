// od_stage_e1: E1 stage of both pipes and the E2 pipeline registers.
//
// Operands (od_fwd) and flags (od_flag_pipe) forwarded from E2 and W; FP operands from an FLW
// in W. A false predicate squashes every effect of an extension instruction, which still
// retires with the same timing. Pipe 0: ALU, branch resolution (od_branch_unit: the condition
// and a select among the targets formed in D; JALR adds rs1 + imm here). Pipe 1: ALU, MUL
// stage 1 (od_mul), the divider (od_div, holds E1 18 cycles), FPU stage 1 (od_fpu;
// FDIV.S/FSQRT.S hold E1), SIMD and the MAC unit (od_dsp_pipe). The memory pipe (od_mem_pipe)
// and the hardware-loop unit feed their E1 results in; the E2 registers take every result.
//
// Latency: ALU, SIMD, branch and flag results reach E2 at the end of the cycle; MUL, MAC and
// FPU results leave their units in E2 or W (mul_result_o, mac_*_o, fpu_*_o). Every
// instruction in E1 resolves its next pc in the same cycle (mispredict_o, next_pc_o: late in
// the cycle, to od_pipe_ctrl). Handshakes: none; div_wait_o and fdiv_wait_o come from the E1
// registers and the units' state. E2 never stalls: it loads E1 when E1 advances.
module od_stage_e1
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // E1 registers (od_stage_d)
  input  logic [NUM_SLOTS-1:0] e1_valid_i,
  input  logic                 e1_p1_older_i,
  input  od_e1_t               e1_i [NUM_SLOTS],
  // pipeline control
  input  logic                 e1_stall_i,
  input  logic                 e1_first_i,
  input  logic [NUM_SLOTS-1:0] e1_kill_i,
  input  logic                 flush_i,          // flush from W
  output logic                 div_wait_o,
  output logic                 fdiv_wait_o,
  // resolution (to od_pipe_ctrl) and branch-predictor update
  output logic [NUM_SLOTS-1:0] mispredict_o,
  output logic [NUM_SLOTS-1:0] refetch_o,
  output logic [31:0]          next_pc_o [NUM_SLOTS],
  output od_bp_update_t        bp_update_o,
  // forwarded operands, execute enables (to D, the memory pipe and the loop unit)
  output logic [31:0]          e1_rs1_o [NUM_SLOTS],
  output logic [31:0]          e1_rs2_o [NUM_SLOTS],
  output logic [31:0]          e1_rs3_o [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0] e1_ok_o,          // valid with no exception from D
  output logic                 e1_p0_en_o,       // pipe 0: ... and a true predicate
  // memory pipe (pipe 0)
  input  od_mem_e1_t           mem_i,
  input  logic                 mem_valid_i,      // executing access (from e1_en_o[0])
  // hardware loops: LP.SETUP, back edge
  output logic                 lp_setup_o,       // LP.SETUP with a true predicate
  input  logic                 lp_setup_bad_i,
  input  logic [NUM_SLOTS-1:0] lp_back_i,
  input  logic [31:0]          lp_target_i [NUM_SLOTS],
  input  logic [NUM_HWLOOPS-1:0] lp_dec_i [NUM_SLOTS],  // loops each E1 step decrements
  // E2 registers
  output logic [NUM_SLOTS-1:0] e2_valid_o,
  output logic                 e2_p1_older_o,
  output od_ex_t               e2_o [NUM_SLOTS],
  // W: forwarding sources, flag writes, retirement
  input  logic [NUM_SLOTS-1:0] w_valid_i,
  input  od_ex_t               w_i [NUM_SLOTS],
  input  logic [31:0]          w_result_fwd_i [NUM_SLOTS],
  input  od_flag_wr_t          w_fwr_i [NUM_SLOTS],
  input  logic                 w_p1_older_i,
  input  logic [NUM_SLOTS-1:0] w_retire_i,
  // integer register writes of W and of the debugger: Z, N, V of the branch file
  input  logic                 rf_we_i    [W_RF_PORTS],
  input  logic [4:0]           rf_waddr_i [W_RF_PORTS],
  input  logic [31:0]          rf_wdata_i [W_RF_PORTS],
  input  logic                 dbg_gpr_we_i,
  input  logic [4:0]           dbg_gpr_waddr_i,
  input  logic [31:0]          dbg_gpr_wdata_i,
  // branch-file CSRs and interrupt save and restore
  input  logic                 dspflags_we_i,
  input  logic                 dspxv_we_i,
  input  logic                 dspstat_we_i,
  input  logic [31:0]          dsp_wdata_i,
  output logic [31:0]          dspflags_o,
  output logic [31:0]          dspxv_o,
  output logic [31:0]          dspstat_o,
  output od_bf_save_t          flags_saved_o,
  output logic [ACC_W-1:0]     acc_o [NUM_ACC],
  input  logic                 dsp_restore_i,
  input  od_bf_save_t          flags_restore_i,
  input  logic [NUM_ACC-1:0][ACC_W-1:0] acc_restore_i,
  // results delivered in E2 and W
  input  logic [2:0]           frm_i,
  output logic [31:0]          mul_result_o,     // E2
  output logic [31:0]          fpu_result_o,     // W
  output logic [4:0]           fpu_fflags_o,     // W
  output logic [31:0]          mac_gpr_o,        // W
  output logic                 mac_z_o,
  output logic                 mac_n_o,
  output logic                 mac_v_o
);

  logic        e1_adv;
  od_decoded_t e1_dec [NUM_SLOTS];

  assign e1_adv = !e1_stall_i;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e1_dec
    assign e1_dec[p] = e1_i[p].dec;
  end

  // ------------------------------------------------------------------------------------------
  // Operand forwarding from W and E2 (od_fwd)
  // ------------------------------------------------------------------------------------------
  logic [31:0] e1_rs1_q    [NUM_SLOTS];
  logic [31:0] e1_rs2_q    [NUM_SLOTS];
  logic [31:0] e1_rs1_int  [NUM_SLOTS];
  logic [31:0] e1_rs2_int  [NUM_SLOTS];
  logic [4:0]  e1_rs1_addr [NUM_SLOTS];
  logic [4:0]  e1_rs2_addr [NUM_SLOTS];

  // FP operands bypass the integer network (address 0 never matches an integer producer).
  // Their only producer still in flight when a consumer is in E1 is an FLW in W (load latency
  // 2): FPU results are written at W and reach the consumer through the D-stage read. Both
  // networks take the W registers (w_i), not the W view of od_stage_w: a load outside the TCMs
  // completes at W while E1 stalls and holds nothing (its first held cycle flushed E1), so the
  // peripheral, ITCM and bus read data of the view and its error never reach the operands or
  // the address adders.
  logic        w_flw;      // an FLW in W (pipe 0) writes FP register w_i[0].rd
  logic [31:0] w_flw_data;
  assign w_flw = w_valid_i[0] && w_i[0].frd_we;
  assign w_flw_data = w_i[0].result;

  function automatic logic flw_hit(input logic flw, input logic [4:0] rd, input logic [4:0] a);
    return flw && (rd == a);
  endfunction

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_fwd_addr
    logic rs1_fp;
    logic rs2_fp;
    assign rs1_fp = (e1_dec[p].rs1_class == RC_FP);
    assign rs2_fp = (e1_dec[p].rs2_class == RC_FP);
    assign e1_rs1_q[p] = e1_i[p].rs1;
    assign e1_rs2_q[p] = e1_i[p].rs2;
    assign e1_rs1_addr[p] = rs1_fp ? 5'd0 : e1_dec[p].rs1;
    assign e1_rs2_addr[p] = rs2_fp ? 5'd0 : e1_dec[p].rs2;
    assign e1_rs1_o[p] = (rs1_fp && flw_hit(w_flw, w_i[0].rd, e1_dec[p].rs1)) ?
                         w_flw_data : e1_rs1_int[p];
    assign e1_rs2_o[p] = (rs2_fp && flw_hit(w_flw, w_i[0].rd, e1_dec[p].rs2)) ?
                         w_flw_data : e1_rs2_int[p];
    assign e1_rs3_o[p] = flw_hit(w_flw, w_i[0].rd, e1_dec[p].rs3) ? w_flw_data :
                         e1_i[p].rs3;
  end

  // The FPU's rounded W result is not offered to the integer network: the scoreboard holds its
  // consumers in D until the result is written (register-file write-through), so it is never
  // forwarded into E1.
  logic [NUM_SLOTS-1:0] w_fwd_valid;
  assign w_fwd_valid = {w_valid_i[1] && (w_i[1].unit != UNIT_FPU), w_valid_i[0]};

  od_fwd u_fwd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .e1_rs1_addr_i (e1_rs1_addr),
    .e1_rs2_addr_i (e1_rs2_addr),
    .e1_rs1_i      (e1_rs1_q),
    .e1_rs2_i      (e1_rs2_q),
    .e2_valid_i    (e2_valid_o),
    .e2_i          (e2_o),
    .w_valid_i     (w_fwd_valid),
    .w_i           (w_i),
    .w_result_i    (w_result_fwd_i),
    .e1_rs1_o      (e1_rs1_int),
    .e1_rs2_o      (e1_rs2_int)
  );

  // ------------------------------------------------------------------------------------------
  // ALUs, predicates and flags
  // ------------------------------------------------------------------------------------------
  logic [31:0] alu_a      [NUM_SLOTS];
  logic [31:0] alu_b      [NUM_SLOTS];
  logic [31:0] alu_result [NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_alu
    assign e1_ok_o[p] = e1_valid_i[p] && !e1_i[p].exc;
    assign alu_a[p] = e1_dec[p].use_pc ? e1_dec[p].pc : e1_rs1_o[p];
    assign alu_b[p] = e1_dec[p].use_imm ? e1_dec[p].imm : e1_rs2_o[p];

    od_alu u_alu (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .op_i     (e1_dec[p].alu_op),
      .a_i      (alu_a[p]),
      .b_i      (alu_b[p]),
      .result_o (alu_result[p])
    );
  end

  // Branch file: flags forwarded to E1, predicates, compares and flag logic of both pipes.
  logic        pred_en  [NUM_SLOTS];
  logic        flag_val [NUM_SLOTS];
  logic [3:0]  lmask_val [NUM_SLOTS];
  logic [3:0]  e1_mask;      // lane mask f4..f7 seen in E1
  od_pred_e    e1_pred  [NUM_SLOTS];
  od_dsp_op_t  e1_op    [NUM_SLOTS];
  logic [4:0]  e1_f_rs1 [NUM_SLOTS];
  logic [4:0]  e1_f_rs2 [NUM_SLOTS];
  logic        e1_freg_acc [NUM_SLOTS];
  logic [4:0]  e1_freg  [NUM_SLOTS];
  od_flag_wr_t e2_fwr   [NUM_SLOTS];
  logic        w_retire [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e1_en;

  assign e1_p0_en_o = e1_en[0];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_flag_in
    assign e1_pred[p] = e1_dec[p].pred;
    assign e1_op[p] = e1_dec[p].dsp_op;
    assign e1_f_rs1[p] = e1_dec[p].rs1;
    assign e1_f_rs2[p] = e1_dec[p].rs2;
    assign e1_freg_acc[p] = e1_dec[p].freg_acc;
    assign e1_freg[p] = e1_dec[p].freg;
    assign e1_en[p] = e1_ok_o[p] && pred_en[p];
    assign w_retire[p] = w_retire_i[p];
  end

  od_flag_pipe u_flag_pipe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .e1_live_i         (e1_ok_o),
    .e1_pred_i         (e1_pred),
    .e1_op_i           (e1_op),
    .e1_a_i            (e1_rs1_o),
    .e1_b_i            (alu_b),
    .e1_rs1_field_i    (e1_f_rs1),
    .e1_rs2_field_i    (e1_f_rs2),
    .e1_freg_acc_i     (e1_freg_acc),
    .e1_freg_i         (e1_freg),
    .e1_enable_o       (pred_en),
    .e1_flag_o         (flag_val),
    .e1_lmask_o        (lmask_val),
    .e1_mask_o         (e1_mask),
    .e2_valid_i        (e2_valid_o),
    .e2_i              (e2_o),
    .e2_wr_i           (e2_fwr),
    .e2_p1_older_i     (e2_p1_older_o),
    .w_valid_i         (w_fwd_valid),
    .w_i               (w_i),
    .w_result_i        (w_result_fwd_i),
    .w_wr_i            (w_fwr_i),
    .w_p1_older_i      (w_p1_older_i),
    .w_retire_i        (w_retire),
    .x_we_i            (rf_we_i),
    .x_waddr_i         (rf_waddr_i),
    .x_wdata_i         (rf_wdata_i),
    .dbg_we_i          (dbg_gpr_we_i),
    .dbg_waddr_i       (dbg_gpr_waddr_i),
    .dbg_wdata_i       (dbg_gpr_wdata_i),
    .csr_flags_we_i    (dspflags_we_i),
    .csr_xv_we_i       (dspxv_we_i),
    .csr_stat_we_i     (dspstat_we_i),
    .csr_wdata_i       (dsp_wdata_i),
    .csr_flags_rdata_o (dspflags_o),
    .csr_xv_rdata_o    (dspxv_o),
    .csr_stat_rdata_o  (dspstat_o),
    .saved_o           (flags_saved_o),
    .restore_i         (dsp_restore_i),
    .restore_data_i    (flags_restore_i)
  );

  // ------------------------------------------------------------------------------------------
  // Resolution
  // ------------------------------------------------------------------------------------------
  // Every instruction in E1 checks the pc the front end predicted after it (a non-branch
  // predicted taken is a mispredict too); the compares with the sequential and the taken
  // target were formed in D. The older mispredict wins and squashes the younger instruction.
  logic                 is_branch;
  logic                 br_taken;
  logic [31:0]          br_next_pc;
  logic                 br_is_seq;
  logic                 br_pred_ok;
  logic [31:0]          exec_pc  [NUM_SLOTS];  // next pc before the hardware-loop back edge
  logic [NUM_SLOTS-1:0] exec_seq;              // exec_pc == the sequential pc
  logic [NUM_SLOTS-1:0] exec_ok;               // exec_pc == the predicted pc
  logic                 lp_setup_e1;
  logic                 lp_setup_redirect;

  od_branch_unit u_branch_unit (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .op_i           (e1_dec[0].br_op),
    .rs1_i          (e1_rs1_o[0]),
    .rs2_i          (e1_rs2_o[0]),
    .imm_i          (e1_dec[0].imm),
    .seq_pc_i       (e1_i[0].seq_pc),
    .taken_pc_i     (e1_i[0].taken_pc),
    .pred_pc_i      (e1_i[0].pred_pc),
    .seq_ok_i       (e1_i[0].seq_ok),
    .taken_ok_i     (e1_i[0].taken_ok),
    .taken_is_seq_i (e1_i[0].taken_is_seq),
    .taken_o        (br_taken),
    .next_pc_o      (br_next_pc),
    .next_is_seq_o  (br_is_seq),
    .pred_ok_o      (br_pred_ok)
  );

  assign is_branch = e1_ok_o[0] && (e1_dec[0].unit == UNIT_BRANCH);
  assign exec_pc[0] = is_branch ? br_next_pc : e1_i[0].seq_pc;
  assign exec_seq[0] = !is_branch || br_is_seq;
  assign exec_ok[0] = is_branch ? br_pred_ok : e1_i[0].seq_ok;
  assign exec_pc[1] = e1_i[1].seq_pc;
  assign exec_seq[1] = 1'b1;
  assign exec_ok[1] = e1_i[1].seq_ok;

  // Hardware loops: an instruction at the end of an active body continues at the loop start
  // when it would otherwise continue sequentially; the front end predicted this back edge,
  // so it is checked here like a branch target. An LP.SETUP always redirects to pc + 4 (the
  // front end then fetches the body with the new loop state), unless it traps at W. A cut
  // instruction (CUT_PRED) is refetched from its own pc with prediction suppressed.
  assign lp_setup_e1 = e1_ok_o[0] && (e1_dec[0].unit == UNIT_LOOP) &&
                       (e1_dec[0].dsp_op.funct3 == 3'b110);
  assign lp_setup_redirect = lp_setup_e1 && !lp_setup_bad_i;
  assign lp_setup_o = lp_setup_e1 && pred_en[0];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_resolve
    logic lp_taken;
    logic next_ok;
    assign lp_taken = lp_back_i[p] && exec_seq[p];
    assign next_pc_o[p] = e1_i[p].refetch ? e1_dec[p].pc :
                          (lp_taken ? lp_target_i[p] : exec_pc[p]);
    assign next_ok = lp_taken ? (lp_target_i[p] == e1_i[p].pred_pc) : exec_ok[p];
    assign refetch_o[p] = e1_valid_i[p] && e1_i[p].refetch;
    assign mispredict_o[p] = refetch_o[p] ||
                             (e1_ok_o[p] && (!next_ok || ((p == 0) && lp_setup_redirect)));
  end

  always_comb begin
    bp_update_o = '0;
    bp_update_o.valid = e1_first_i && !flush_i && is_branch && !e1_kill_i[0];
    bp_update_o.pc = e1_dec[0].pc;
    bp_update_o.compressed = e1_dec[0].compressed;
    bp_update_o.is_cond = !(e1_dec[0].br_op inside {BR_JAL, BR_JALR});
    bp_update_o.is_call = (e1_dec[0].br_op inside {BR_JAL, BR_JALR}) && e1_dec[0].rd_we &&
                          (e1_dec[0].rd inside {5'd1, 5'd5});
    bp_update_o.is_ret = (e1_dec[0].br_op == BR_JALR) && (e1_dec[0].rd == 5'd0) &&
                         (e1_dec[0].rs1 inside {5'd1, 5'd5});
    bp_update_o.taken = br_taken;
    bp_update_o.target = br_next_pc;
    bp_update_o.mispredict = mispredict_o[0];
  end

  // ------------------------------------------------------------------------------------------
  // Multiplier and divider (pipe 1)
  // ------------------------------------------------------------------------------------------
  // Multiplier: stage 1 in E1, result in E2.
  logic mul_valid;
  assign mul_valid = e1_ok_o[1] && (e1_dec[1].unit == UNIT_MUL);

  od_mul u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (mul_valid),
    .en_i     (e1_adv),
    .op_i     (e1_dec[1].mul_op),
    .a_i      (e1_rs1_o[1]),
    .b_i      (e1_rs2_o[1]),
    .result_o (mul_result_o)
  );

  // Divider: holds E1 from its start until its result is taken into E2. A result that
  // completes while the LSU of the partner still holds E1 is kept in div_done_q. A squashed
  // divide stays in the divider, which completes it for the replay (od_div).
  logic        div_in_e1;
  logic        div_start;
  logic        div_attached;
  logic        div_take;
  logic        div_retire;
  logic        div_done;
  logic [31:0] div_result;
  logic        div_done_q;
  logic        div_last;
  logic [31:0] div_result_q;
  logic [31:0] div_value;

  assign div_in_e1 = e1_ok_o[1] && (e1_dec[1].unit == UNIT_DIV);
  assign div_start = div_in_e1 && !div_attached && !div_done_q && !flush_i && !e1_kill_i[1];
  assign div_take = div_in_e1 && e1_adv && (div_done || div_done_q) && !flush_i;
  assign div_retire = w_retire_i[1] && (w_i[1].unit == UNIT_DIV);
  // The stall uses the divider's registered state only: in its result cycle the divide leaves
  // E1 unless it is killed, and a killed one leaves E1 anyway.
  assign div_wait_o = div_in_e1 && !div_last && !div_done_q;
  assign div_value = div_done_q ? div_result_q : div_result;

  od_div u_div (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (div_start),
    .kill_i     (flush_i || e1_kill_i[1]),
    .take_i     (div_take),
    .retire_i   (div_retire),
    .op_i       (e1_dec[1].div_op),
    .a_i        (e1_rs1_o[1]),
    .b_i        (e1_rs2_o[1]),
    .attached_o (div_attached),
    .done_o     (div_done),
    .last_o     (div_last),
    .result_o   (div_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_done_q <= 1'b0;
    end else if (flush_i || e1_adv) begin
      div_done_q <= 1'b0;
    end else if (div_done) begin
      div_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_done) begin
      div_result_q <= div_result;
    end
  end

  // ------------------------------------------------------------------------------------------
  // FPU (pipe 1)
  // ------------------------------------------------------------------------------------------
  // Its E1, E2 and W stages run in step with the pipe, whose E2 and W never stall: a
  // pipelined operation leaves E1 when the pipe advances (kill_e1_i keeps it in E1 while the
  // partner holds E1); FDIV.S/FSQRT.S hold E1 (fpu_hold) until their hand-over cycle, and the
  // pair's instruction of pipe 0 waits with them so retirement stays in program order. Should
  // the partner still hold E1 after the hand-over, stall_i keeps the hand-over state (the
  // unit's E2 and W are empty by then: nothing younger entered it). A younger FPU operation
  // paired with a mispredicting older instruction is cancelled at once (kill_e1_i); a flush at
  // W cancels all three stages (kill_i), and so does an interrupt entry, which flushes from W.
  // The W result is the pipe-1 W result (FP or integer register).
  logic       fpu_valid;
  logic       fpu_divsqrt;
  logic       fpu_ready;
  logic       fpu_kill_e1;
  logic       fpu_stall;
  logic [2:0] fpu_rm;
  logic       fpu_out_valid;
  logic       fpu_out_int;
  logic       fdiv_retire;

  assign fpu_valid = e1_ok_o[1] && (e1_dec[1].unit == UNIT_FPU);
  assign fpu_divsqrt = e1_dec[1].fpu_op inside {FPU_DIV, FPU_SQRT};
  // Dynamic rounding: frm is the value in program order (issue holds the instruction in D
  // while a CSR instruction on frm or fcsr is in flight) and legal (checked in D).
  assign fpu_rm = (e1_dec[1].fp_rm == 3'b111) ? frm_i : e1_dec[1].fp_rm;
  assign fdiv_wait_o = fpu_valid && !fpu_ready;
  // FDIV.S and FSQRT.S are OP-FP with funct7 0001100 and 0101100.
  assign fdiv_retire = w_retire_i[1] && (w_i[1].unit == UNIT_FPU) &&
                       (w_i[1].insn[6:0] == 7'b101_0011) &&
                       (w_i[1].insn[31:25] inside {7'b000_1100, 7'b010_1100});
  assign fpu_kill_e1 = e1_kill_i[1] || (!e1_adv && !fpu_divsqrt);
  assign fpu_stall = fpu_valid && fpu_divsqrt && fpu_ready && !e1_adv;

  od_fpu u_fpu (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (fpu_valid),
    .in_ready_o   (fpu_ready),
    .op_i         (e1_dec[1].fpu_op),
    .rm_i         (fpu_rm),
    .a_i          (e1_rs1_o[1]),
    .b_i          (e1_rs2_o[1]),
    .c_i          (e1_rs3_o[1]),
    .kill_i       (flush_i),
    .kill_e1_i    (fpu_kill_e1),
    .stall_i      (fpu_stall),
    .divsqrt_retire_i (fdiv_retire),
    .out_valid_o  (fpu_out_valid),
    .out_result_o (fpu_result_o),
    .out_fflags_o (fpu_fflags_o),
    .out_int_o    (fpu_out_int)
  );

  // ------------------------------------------------------------------------------------------
  // DSP datapath of pipe 1: SIMD in E1, MAC unit over E1, E2 and W
  // ------------------------------------------------------------------------------------------
  logic [31:0]      simd_result;
  logic             simd_sat;
  logic [ACC_W-1:0] acc_restore_data [NUM_ACC];

  for (genvar i = 0; i < NUM_ACC; i++) begin : gen_acc_restore
    assign acc_restore_data[i] = acc_restore_i[i];
  end

  od_dsp_pipe u_dsp_pipe (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .e1_mac_i           (e1_en[1] && (e1_dec[1].unit == UNIT_MAC) && !e1_kill_i[1] &&
                         !flush_i),
    .e1_op_i            (e1_dec[1].dsp_op),
    .e1_acc_dst_i       (e1_dec[1].acc_dst),
    .e1_acc_src_i       (e1_dec[1].acc_src),
    .e1_rs1_field_i     (e1_dec[1].rs1),
    .e1_rs2_field_i     (e1_dec[1].rs2),
    .e1_a_i             (e1_rs1_o[1]),
    .e1_b_i             (e1_rs2_o[1]),
    .e1_lmask_i         (e1_mask),
    .e1_adv_i           (e1_adv),
    .e1_simd_result_o   (simd_result),
    .e1_simd_sat_o      (simd_sat),
    .flush_i            (flush_i),
    .w_valid_i          (w_valid_i[1]),
    .w_retire_i         (w_retire_i[1]),
    .w_gpr_o            (mac_gpr_o),
    .w_z_o              (mac_z_o),
    .w_n_o              (mac_n_o),
    .w_v_o              (mac_v_o),
    .acc_o              (acc_o),
    .acc_restore_i      (dsp_restore_i),
    .acc_restore_data_i (acc_restore_data)
  );

  // ------------------------------------------------------------------------------------------
  // E1 -> E2
  // ------------------------------------------------------------------------------------------
  od_ex_t e2_d[NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_d
    // The decoded struct carries the fields of every unit; E1 uses those of its own units.
    /* verilator lint_off UNUSEDSIGNAL */
    od_decoded_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        exc;
    logic        mem;
    logic        act;   // executes: no exception and a true predicate
    logic        ser;   // access outside the TCMs
    logic [31:0] result;
    assign d = e1_dec[p];
    assign exc = e1_i[p].exc || ((p == 0) && (mem_i.exc || lp_setup_bad_i));
    // A DTCM access; an access outside the TCMs is performed at W (serial).
    assign mem = (p == 0) && mem_valid_i && !mem_i.exc && !mem_i.serial;
    assign act = !exc && pred_en[p];
    assign ser = (p == 0) && mem_valid_i && mem_i.serial;

    always_comb begin
      unique case (d.unit)
        UNIT_ALU:    result = alu_result[p];
        UNIT_BRANCH: result = e1_i[p].seq_pc;  // link address
        UNIT_DIV:    result = div_value;
        UNIT_SIMD:   result = simd_result;
        UNIT_AGU:    result = mem_i.pget;
        default:     result = '0;
      endcase
    end

    always_comb begin
      e2_d[p] = '0;
      e2_d[p].pc = d.pc;
      e2_d[p].insn = d.instr;
      e2_d[p].unit = d.unit;
      e2_d[p].load = mem && !d.mem_store;
      e2_d[p].store = mem && d.mem_store;
      e2_d[p].rd_we = act && d.rd_we && (d.rd_class == RC_INT) && (d.rd != 5'd0);
      e2_d[p].frd_we = act && d.rd_we && (d.rd_class == RC_FP);
      e2_d[p].rd = d.rd;
      e2_d[p].result = result;
      e2_d[p].rd2_we = (p == 0) && act && d.rd2_we;
      e2_d[p].rd2 = d.rd2;
      // Flag writes: the static flag, V of a SIMD result (MAC-unit instructions get theirs at
      // W), the accumulator written; Z and N of integer results come from their values.
      e2_d[p].fwr.sflag_we = act && d.flag_we && !d.flag_lanes;
      e2_d[p].fwr.sflag_idx = d.flag_dst;
      e2_d[p].fwr.sflag_val = flag_val[p];
      e2_d[p].fwr.lmask_we = act && d.flag_lanes;
      e2_d[p].fwr.lmask = lmask_val[p];
      e2_d[p].fwr.v = (d.unit == UNIT_SIMD) && simd_sat;
      e2_d[p].fwr.acc_we = act && d.acc_we;
      e2_d[p].fwr.acc_idx = d.acc_dst;
      e2_d[p].exc = exc;
      e2_d[p].cause = e1_i[p].exc ? e1_i[p].cause : (mem_i.exc ? mem_i.cause : EXC_HWLOOP_SETUP);
      e2_d[p].tval = (e1_i[p].exc || mem_i.exc) ? (e1_i[p].exc ? e1_i[p].tval : mem_i.tval) :
                     '0;
      e2_d[p].next_pc = next_pc_o[p];
      e2_d[p].loop_act = act && (d.unit == UNIT_LOOP);
      e2_d[p].lp_dec = lp_dec_i[p];
      e2_d[p].sys_op = d.sys_op;
      e2_d[p].csr_op = d.csr_op;
      e2_d[p].csr_addr = d.csr_addr;
      // CSRRWI/CSRRSI/CSRRCI (funct3[2]) take the rs1 field as a zero-extended immediate.
      e2_d[p].csr_wdata = d.instr[14] ? {27'h0, d.instr[19:15]} : e1_rs1_o[p];
      e2_d[p].csr_write = (d.csr_op == CSR_RW) || (d.instr[19:15] != 5'd0);
      e2_d[p].rs1_addr = d.rs1_used ? d.rs1 : 5'd0;
      e2_d[p].rs2_addr = d.rs2_used ? d.rs2 : 5'd0;
      e2_d[p].rs1_rdata = d.rs1_used ? e1_rs1_o[p] : 32'h0;
      e2_d[p].rs2_rdata = d.rs2_used ? e1_rs2_o[p] : 32'h0;
      e2_d[p].mem_addr = mem_i.addr;
      e2_d[p].mem_rmask = (mem && !d.mem_store) ? mem_i.be : 4'h0;
      e2_d[p].mem_wmask = (mem && d.mem_store) ? mem_i.be : 4'h0;
      e2_d[p].mem_wdata = ((mem || ser) && d.mem_store) ? mem_i.lane_data : 32'h0;
      e2_d[p].replay = (p == 0) && mem && mem_i.replay;
      e2_d[p].serial = ser;
      e2_d[p].periph = mem_i.periph;
      e2_d[p].itcm = mem_i.itcm;
      e2_d[p].device = mem_i.device;
      e2_d[p].mem_size = d.mem_size;
      e2_d[p].mem_unsigned = d.mem_unsigned;
      if (ser) begin
        e2_d[p].mem_rmask = d.mem_store ? 4'h0 : mem_i.be;
        e2_d[p].mem_wmask = d.mem_store ? mem_i.be : 4'h0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_o <= '0;
      e2_p1_older_o <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
        e2_valid_o[p] <= e1_valid_i[p] && e1_adv && !flush_i && !e1_kill_i[p] && !e1_i[p].refetch;
      end
      if (e1_adv) begin
        e2_p1_older_o <= e1_p1_older_i;
      end
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_regs
    always_ff @(posedge clk_i) begin
      if (e1_adv && e1_valid_i[p]) begin
        e2_o[p] <= e2_d[p];
      end
    end
    assign e2_fwr[p] = e2_valid_o[p] ? e2_o[p].fwr : '0;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // The divider is attached only to the DIV in E1.
  a_div_attached_in_e1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!div_attached || div_in_e1 || flush_i));
  // The FPU delivers in W exactly for the FPU instruction of pipe 1 in W.
  a_fpu_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fpu_out_valid == (w_valid_i[1] && (w_i[1].unit == UNIT_FPU))));
  a_fpu_int_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!fpu_out_valid || (fpu_out_int == !w_i[1].frd_we) || !(w_i[1].rd_we || w_i[1].frd_we)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
