// od_core: back end of the Omaha-DSP pipeline: D-stage decode and issue, E1, E2 and W.
//
// D: two decoders, the integer and FP register files read (write-through from W), od_issue,
// which returns issue_count_o (0..2) to the align unit in the same cycle. Pipe 0: LSU (pointer
// accesses, dual X/Y load, FLW, FSW), branch, ALU, CSR, system, flag, pointer set-up; pipe 1:
// ALU, MUL, DIV, MAC, SIMD, flag, FPU; a program-order bit travels with the pair. E1: operands
// (od_fwd) and flags (od_flag_pipe) forwarded from E2 and W; a false predicate squashes every
// effect of an extension instruction, which still retires with the same timing. ALUs, branch
// resolution (pipe 0), od_agu, LSU request or store-buffer allocation, MUL stage 1, MAC and
// SIMD (od_dsp_pipe), the divider (holds E1 34 cycles), FPU stage 1 (od_fpu; FDIV.S/FSQRT.S
// hold E1 28 cycles, the pipe-0 partner waits with them). E2: load data, MUL stage 2, MAC
// accumulate, FPU stage 2. W (od_commit): precise exceptions; results, flags, pointers,
// accumulators, FP registers, fflags and stores committed; CSRs. Latencies: ALU, SIMD, flag
// results: no stall; load, MUL, ACC.EXT results and the dynamic flags of loads and MAC-unit
// instructions: one stall at distance 1; MAC to MAC on one accumulator: none; CSR read: two;
// FPU results (FP or integer, written at W, read in D): two. A mispredict in E1 redirects the
// front end in the same cycle (redirect_o), a trap, mret or FENCE.I at W likewise. Only D and
module od_core
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // front end (D stage)
  input  od_fetch_instr_t instr_i [NUM_SLOTS],
  output logic [1:0]      issue_count_o,
  output od_redirect_t    redirect_o,
  output od_bp_update_t   bp_update_o,
  // data TCMs
  output tcm_req_t        xdtcm_req_o,
  input  tcm_rsp_t        xdtcm_rsp_i,
  output logic [Cfg.tcm_banks-1:0] xdtcm_claim_o,   // banks the core may use (from flops)
  input  logic [Cfg.tcm_banks-1:0] xdtcm_refuse_i,  // registered refusal (slave's slot)
  output tcm_req_t        ydtcm_req_o,
  input  tcm_rsp_t        ydtcm_rsp_i,
  output logic [Cfg.tcm_banks-1:0] ydtcm_claim_o,
  input  logic [Cfg.tcm_banks-1:0] ydtcm_refuse_i,
  // hardware loops and loop buffer: loop state loaded by the front end with every redirect,
  // loop-buffer lock control
  output od_hwloop_pkg::od_lp_set_t lp_restore_o,
  output logic            lb_lock_on_fill_o,
  output logic            lb_unlock_all_o,
  // core-local peripheral registers (interrupt controller)
  output tcm_req_t        periph_req_o,
  input  tcm_rsp_t        periph_rsp_i,
  // bus interface unit, data side (AXI loads and posted stores)
  output tcm_req_t        biu_req_o,
  input  tcm_rsp_t        biu_rsp_i,
  input  logic            biu_wr_pending_i,
  // PMP check of the fetch line in F2: fault bit k for the 4 bytes at line + 4k
  input  logic [31:0]     pmp_if_addr_i,
  output logic [1:0]      pmp_if_fault_o,
  // interrupt controller
  input  logic                  irq_valid_i,
  input  logic [5:0]            irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  output logic [IRQ_PRIO_W-1:0] irq_cur_level_o,
  output logic                  irq_ack_o,
  output logic [5:0]            irq_ack_id_o,
  output logic                  irq_done_o,
  output logic [5:0]            irq_done_id_o,
  // debug unit: run control, register port, breakpoints (od_dbg_ctrl)
  input  logic                 dbg_halt_req_i,
  input  logic                 dbg_resume_req_i,
  input  logic                 dbg_step_req_i,
  output logic                 dbg_halted_o,
  output logic [31:0]          dbg_halted_pc_o,
  output od_debug_pkg::od_dbg_cause_e dbg_halt_cause_o,
  output logic [od_debug_pkg::DBG_IDX_W-1:0] dbg_halt_index_o,
  input  logic                 dbg_reg_req_i,
  input  logic                 dbg_reg_we_i,
  input  od_debug_pkg::od_dbg_space_e dbg_reg_space_i,
  input  logic [11:0]          dbg_reg_addr_i,
  input  logic [31:0]          dbg_reg_wdata_i,
  output logic [31:0]          dbg_reg_rdata_o,
  output logic                 dbg_reg_ack_o,
  output logic                 dbg_reg_err_o,
  input  logic [31:0]          dbg_bp_addr_i [Cfg.dbg_breakpoints],
  input  logic [Cfg.dbg_breakpoints-1:0] dbg_bp_en_i,
  // status
  output logic            sleeping_o,   // WFI
  // retirement
  output od_rvfi_t        rvfi_o [NUM_SLOTS]
);

  // Interrupts, peripheral and bus access, PMP, WFI and debug:
  // E1 stall. Interrupts (od_commit, od_trap): the controller's request is taken at W after the
  // cycle's retiring instructions and flushes E2, E1, D and the front end; the shadow stack
  // saves the loop registers, the branch file and the accumulators (loops inactive). The LSU
  // reaches the controller's registers through periph_req_o, and everything outside the TCMs
  // and that region through the bus interface unit (biu_req_o). PMP (od_pmp): its CSRs through
  // the CSR file at W (a write flushes and refetches), the load and store checks in E1 (access
  // faults with mtval the address) and the check of the fetch line in F2 (pmp_if_*), all under
  // the current privilege. WFI retires as a no-operation:
  // sleeping_o stays 0. Debug (od_dbg_ctrl): a halt request or a breakpoint at D stops issue,
  // the core halts once E1, E2, W and the store buffer are empty, and resume and step redirect
  // the front end to the halted pc; the debugger's GPR accesses use the last read and write
  // ports of the register file. rvfi_o (od_retire) reports the instructions that left W in the
  // previous cycle.

  // The last read and write ports of the integer register file are the debugger's.
  localparam int unsigned NumRead = 5;
  localparam int unsigned NumWrite = 4;

  // ------------------------------------------------------------------------------------------
  // Signals crossing stages
  // ------------------------------------------------------------------------------------------
  logic                 flush_w;        // trap, mret or FENCE.I at W: flush E2, E1, D, front
  logic [31:0]          flush_w_pc;
  logic                 e1_redirect;    // mispredict resolved in E1 (late in the cycle)
  logic                 e1_stall;       // E1 keeps its instructions (from flops)
  logic                 e1_adv;         // E1 moves to E2 at the end of the cycle
  logic                 e1_first;       // E1 holds its instructions' first cycle
  logic                 d_squash;       // D issues nothing (the cycle after a redirect)
  logic [NUM_SLOTS-1:0] e1_kill;        // younger E1 instruction squashed by an older one
  logic [2:0]           frm;            // dynamic rounding mode (CSR frm)
  // Squash of the FPU operation in E1 alone (kill_e1_i). An interrupt entry flushes from W
  // (flush_w cancels every FPU stage and an iterating FDIV.S/FSQRT.S), so it is not used.
  logic                 irq_e1_kill;

  assign irq_e1_kill = 1'b0;

  // ------------------------------------------------------------------------------------------
  // D: decode, register read, issue
  // ------------------------------------------------------------------------------------------
  od_decoded_t          dec_raw [NUM_SLOTS];
  od_decoded_t          dec     [NUM_SLOTS];
  logic [4:0]           rf_raddr [NumRead];
  logic [31:0]          rf_rdata [NumRead];
  logic                 rf_we    [NumWrite];
  logic [4:0]           rf_waddr [NumWrite];
  logic [31:0]          rf_wdata [NumWrite];
  // FP register file: rs1, rs2 and rs3 of both D instructions; written at W by the FLW of pipe
  // 0 and the FPU of pipe 1.
  localparam int unsigned FpNumRead = 3 * NUM_SLOTS;
  logic [4:0]           frf_raddr [FpNumRead];
  logic [31:0]          frf_rdata [FpNumRead];
  logic                 frf_we    [NUM_SLOTS];
  logic [4:0]           frf_waddr [NUM_SLOTS];
  logic [31:0]          frf_wdata [NUM_SLOTS];

  logic dbg_block;
  logic dbg_single;
  logic dbg_irq_mask;

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_decode
    od_decoder u_decoder (
      .instr_i (instr_i[i]),
      .dec_o   (dec_raw[i])
    );

    // The debug run control blocks issue (both slots) or lets slot 0 issue alone.
    always_comb begin
      dec[i] = dec_raw[i];
      dec[i].valid = instr_i[i].valid && !dbg_block && !((i == 1) && dbg_single);
    end

    assign rf_raddr[2*i] = dec[i].rs1;
    assign rf_raddr[2*i+1] = dec[i].rs2;
    assign frf_raddr[3*i] = dec[i].rs1;
    assign frf_raddr[3*i+1] = dec[i].rs2;
    assign frf_raddr[3*i+2] = dec[i].rs3;
  end

  od_regfile #(
    .NumRead  (NumRead),
    .NumWrite (NumWrite)
  ) u_regfile (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .raddr_i (rf_raddr),
    .rdata_o (rf_rdata),
    .we_i    (rf_we),
    .waddr_i (rf_waddr),
    .wdata_i (rf_wdata)
  );

  od_regfile #(
    .NumRead  (FpNumRead),
    .NumWrite (NUM_SLOTS),
    .ZeroReg  (1'b0)
  ) u_fp_regfile (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .raddr_i (frf_raddr),
    .rdata_o (frf_rdata),
    .we_i    (frf_we),
    .waddr_i (frf_waddr),
    .wdata_i (frf_wdata)
  );

  // E1 pipeline registers (declared here: the scoreboard reads them)
  logic [NUM_SLOTS-1:0] e1_valid_q;
  logic                 e1_p1_older_q;
  od_decoded_t          e1_dec_q  [NUM_SLOTS];
  logic [31:0]          e1_rs1_q  [NUM_SLOTS];
  logic [31:0]          e1_rs2_q  [NUM_SLOTS];
  logic [31:0]          e1_rs3_q  [NUM_SLOTS];  // FP rs3 (fused multiply-add)
  logic [NUM_SLOTS-1:0] e1_exc_q;
  logic [NUM_SLOTS-1:0] e1_refetch_q;  // cut instruction (CUT_PRED): refetched from E1
  od_exc_cause_e        e1_cause_q [NUM_SLOTS];
  logic [31:0]          e1_tval_q  [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e2_valid_q;
  od_ex_t                  e2_q [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] w_valid_q;
  od_ex_t               w_reg_q [NUM_SLOTS];  // W pipeline registers
  od_ex_t               w_q [NUM_SLOTS];      // W as retired: with the result of an access at W

  logic                 e1_store;
  logic                 sb_empty;
  logic                 sb_full;
  logic                 sb_almost_full;
  logic [1:0]           issue_count;
  logic [NUM_SLOTS-1:0] pipe_valid;
  logic [NUM_SLOTS-1:0] pipe_sel;
  logic                 p1_older;
  logic [NUM_SLOTS-1:0] d_exc;
  od_exc_cause_e        d_cause [NUM_SLOTS];
  logic [31:0]          d_tval  [NUM_SLOTS];
  logic                 ev_empty;
  logic                 ev_load_use;
  logic                 ev_mul_use;
  logic                 ev_other_dep;
  logic                 ev_sb_full;
  logic                 ev_pair_refused;

  assign e1_store = e1_valid_q[0] && (e1_dec_q[0].unit == UNIT_LSU) && e1_dec_q[0].mem_store;

  // CSR instructions in E2: their result reaches only the register file, and they may write
  // DSPFLAGS at W.
  logic [NUM_SLOTS-1:0] e2_csr;
  logic [4:0]           e2_csr_rd [NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_csr
    assign e2_csr[p] = e2_valid_q[p] && (e2_q[p].unit == UNIT_CSR);
    assign e2_csr_rd[p] = e2_q[p].rd_we ? e2_q[p].rd : 5'd0;
  end

  // FPU instruction in E2 (pipe 1): its destination stays busy until W.
  logic e2_fpu_wr;
  assign e2_fpu_wr = e2_valid_q[1] && (e2_q[1].unit == UNIT_FPU) &&
                     (e2_q[1].rd_we || e2_q[1].frd_we);

  // A CSR instruction on frm or fcsr in E1, E2 or W (pipe 0): frm is written at the end of its
  // W, so an FP instruction with dynamic rounding waits in D until it has left W.
  logic frm_busy;

  function automatic logic is_frm_csr(input logic [11:0] addr);
    return (addr == CSR_FRM) || (addr == CSR_FCSR);
  endfunction

  logic e1_frm_csr;
  logic e2_frm_csr;
  logic w_frm_csr;

  assign e1_frm_csr = (e1_dec_q[0].unit == UNIT_CSR) && is_frm_csr(e1_dec_q[0].csr_addr);
  assign e2_frm_csr = e2_csr[0] && is_frm_csr(e2_q[0].csr_addr);
  assign w_frm_csr = (w_q[0].unit == UNIT_CSR) && is_frm_csr(w_q[0].csr_addr);
  assign frm_busy = (e1_valid_q[0] && e1_frm_csr) || e2_frm_csr || (w_valid_q[0] && w_frm_csr);

  od_issue u_issue (
    .d_instr_i        (dec),
    .e1_hold_i        (e1_stall),
    .flush_i          (d_squash),
    .e1_dec_i         (e1_dec_q),
    .e1_live_i        (e1_valid_q & ~e1_exc_q),
    .e2_csr_i         (e2_csr),
    .e2_csr_rd_i      (e2_csr_rd),
    .e2_fpu_wr_i      (e2_fpu_wr),
    .e2_fpu_rd_class_i(e2_q[1].frd_we ? RC_FP : RC_INT),
    .e2_fpu_rd_i      (e2_q[1].rd),
    .frm_i            (frm),
    .frm_busy_i       (frm_busy),
    .e1_store_i       (e1_store),
    .sb_empty_i       (sb_empty),
    .sb_full_i        (sb_full),
    .sb_almost_full_i (sb_almost_full),
    .issue_count_o    (issue_count),
    .pipe_valid_o     (pipe_valid),
    .pipe_sel_o       (pipe_sel),
    .p1_older_o       (p1_older),
    .d_exc_o          (d_exc),
    .d_cause_o        (d_cause),
    .d_tval_o         (d_tval),
    .ev_empty_o       (ev_empty),
    .ev_load_use_o    (ev_load_use),
    .ev_mul_use_o     (ev_mul_use),
    .ev_other_dep_o   (ev_other_dep),
    .ev_sb_full_o     (ev_sb_full),
    .ev_pair_refused_o(ev_pair_refused)
  );

  assign issue_count_o = issue_count;

  // ------------------------------------------------------------------------------------------
  // E1: operand forwarding from W and E2 (od_fwd)
  // ------------------------------------------------------------------------------------------
  logic [31:0]          w_result [NUM_SLOTS];  // W result, with ACC.EXT from the MAC unit
  logic [31:0]          w_result_fwd [NUM_SLOTS];
  logic [31:0]          e1_rs1 [NUM_SLOTS];
  logic [31:0]          e1_rs2 [NUM_SLOTS];
  logic [31:0]          e1_rs3 [NUM_SLOTS];
  logic [31:0]          e1_rs1_int [NUM_SLOTS];
  logic [31:0]          e1_rs2_int [NUM_SLOTS];

  logic [4:0]           e1_rs1_addr [NUM_SLOTS];
  logic [4:0]           e1_rs2_addr [NUM_SLOTS];

  // FP operands bypass the integer network (address 0 never matches an integer producer).
  // Their only producer still in flight when a consumer is in E1 is an FLW in W (load latency
  // 2): FPU results are written at W and reach the consumer through the D-stage read.
  logic       w_flw;     // an FLW in W (pipe 0) writes FP register w_q[0].rd
  assign w_flw = w_valid_q[0] && w_q[0].frd_we;

  function automatic logic flw_hit(input logic flw, input logic [4:0] rd, input logic [4:0] a);
    return flw && (rd == a);
  endfunction

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_fwd_addr
    logic rs1_fp;
    logic rs2_fp;
    assign rs1_fp = (e1_dec_q[p].rs1_class == RC_FP);
    assign rs2_fp = (e1_dec_q[p].rs2_class == RC_FP);
    assign e1_rs1_addr[p] = rs1_fp ? 5'd0 : e1_dec_q[p].rs1;
    assign e1_rs2_addr[p] = rs2_fp ? 5'd0 : e1_dec_q[p].rs2;
    assign e1_rs1[p] = (rs1_fp && flw_hit(w_flw, w_q[0].rd, e1_dec_q[p].rs1)) ?
                       w_q[0].result : e1_rs1_int[p];
    assign e1_rs2[p] = (rs2_fp && flw_hit(w_flw, w_q[0].rd, e1_dec_q[p].rs2)) ?
                       w_q[0].result : e1_rs2_int[p];
    assign e1_rs3[p] = flw_hit(w_flw, w_q[0].rd, e1_dec_q[p].rs3) ? w_q[0].result :
                       e1_rs3_q[p];
  end

  // The FPU's rounded W result is not offered to the integer network: the scoreboard holds its
  // consumers in D until the result is written (register-file write-through), so it is never
  // forwarded into E1.
  logic [NUM_SLOTS-1:0] w_fwd_valid;
  assign w_fwd_valid = {w_valid_q[1] && (w_q[1].unit != UNIT_FPU), w_valid_q[0]};

  od_fwd u_fwd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .e1_rs1_addr_i (e1_rs1_addr),
    .e1_rs2_addr_i (e1_rs2_addr),
    .e1_rs1_i      (e1_rs1_q),
    .e1_rs2_i      (e1_rs2_q),
    .e2_valid_i    (e2_valid_q),
    .e2_i          (e2_q),
    .w_valid_i     (w_fwd_valid),
    .w_i           (w_q),
    .w_result_i    (w_result_fwd),
    .e1_rs1_o      (e1_rs1_int),
    .e1_rs2_o      (e1_rs2_int)
  );

  // E1 registers. While E1 stalls, the operands are re-captured from the forwarding network,
  // because the producers move on through E2 and W, and an instruction killed by the older
  // one of its pair leaves. The late E1 redirect only clears the valid bits of what D issues
  // in its cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
      e1_p1_older_q <= 1'b0;
    end else if (flush_w) begin
      e1_valid_q <= '0;
    end else if (e1_adv) begin
      e1_valid_q <= e1_redirect ? '0 : pipe_valid;
      e1_p1_older_q <= p1_older;
    end else begin
      e1_valid_q <= e1_valid_q & ~e1_kill;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e1_regs
    always_ff @(posedge clk_i) begin
      if (e1_adv) begin
        if (pipe_valid[p]) begin
          e1_dec_q[p] <= dec[pipe_sel[p]];
          e1_rs1_q[p] <= (dec[pipe_sel[p]].rs1_class == RC_FP) ? frf_rdata[3*pipe_sel[p]] :
                         rf_rdata[2*pipe_sel[p]];
          e1_rs2_q[p] <= (dec[pipe_sel[p]].rs2_class == RC_FP) ? frf_rdata[3*pipe_sel[p]+1] :
                         rf_rdata[2*pipe_sel[p]+1];
          e1_rs3_q[p] <= frf_rdata[3*pipe_sel[p]+2];
          e1_exc_q[p] <= d_exc[pipe_sel[p]] && (dec[pipe_sel[p]].cut != CUT_PRED);
          e1_refetch_q[p] <= (dec[pipe_sel[p]].cut == CUT_PRED);
          e1_cause_q[p] <= d_cause[pipe_sel[p]];
          e1_tval_q[p] <= d_tval[pipe_sel[p]];
        end
      end else if (e1_valid_q[p]) begin
        e1_rs1_q[p] <= e1_rs1[p];
        e1_rs2_q[p] <= e1_rs2[p];
        e1_rs3_q[p] <= e1_rs3[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1: execution
  // ------------------------------------------------------------------------------------------
  logic [31:0]          alu_a [NUM_SLOTS];
  logic [31:0]          alu_b [NUM_SLOTS];
  logic [31:0]          alu_result [NUM_SLOTS];
  logic [31:0]          seq_pc [NUM_SLOTS];
  logic [31:0]          pred_pc [NUM_SLOTS];
  logic [31:0]          next_pc [NUM_SLOTS];
  logic [31:0]          exec_pc [NUM_SLOTS];  // next pc before the hardware-loop back edge
  logic [NUM_SLOTS-1:0] e1_ok;          // valid with no exception from D
  logic [NUM_SLOTS-1:0] mispredict;
  logic                 br_taken;
  logic [31:0]          br_next_pc;
  logic [31:0]          br_link;
  logic                 is_branch;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_alu
    assign e1_ok[p] = e1_valid_q[p] && !e1_exc_q[p];
    assign alu_a[p] = e1_dec_q[p].use_pc ? e1_dec_q[p].pc : e1_rs1[p];
    assign alu_b[p] = e1_dec_q[p].use_imm ? e1_dec_q[p].imm : e1_rs2[p];
    assign seq_pc[p] = e1_dec_q[p].pc + (e1_dec_q[p].compressed ? 32'd2 : 32'd4);
    assign pred_pc[p] = e1_dec_q[p].pred_taken ? e1_dec_q[p].pred_target : seq_pc[p];

    od_alu u_alu (
      .op_i     (e1_dec_q[p].alu_op),
      .a_i      (alu_a[p]),
      .b_i      (alu_b[p]),
      .result_o (alu_result[p])
    );
  end

  // Branch file: flags forwarded to E1, predicates, compares and flag logic of both pipes.
  // e1_en: the E1 instruction executes (no exception from D and a true predicate).
  logic [NUM_SLOTS-1:0] e1_en;
  logic                 pred_en   [NUM_SLOTS];
  logic                 flag_val  [NUM_SLOTS];
  od_pred_e             e1_pred   [NUM_SLOTS];
  od_dsp_op_t           e1_op     [NUM_SLOTS];
  logic [4:0]           e1_f_rs1  [NUM_SLOTS];
  logic [4:0]           e1_f_rs2  [NUM_SLOTS];
  od_flag_wr_t          e2_fwr    [NUM_SLOTS];
  od_flag_wr_t          w_fwr     [NUM_SLOTS];
  logic                 e2_p1_older_q;
  logic                 w_p1_older_q;
  logic                 retire_u  [NUM_SLOTS];
  logic                 dspstat_we;
  logic                 dspflags_we;
  logic [31:0]          dsp_wdata;
  logic [31:0]          dspstat;
  logic [31:0]          dspflags;
  logic [NUM_SFLAGS+3:0] flags_saved;
  logic                 dsp_restore;
  od_sh_dsp_t           dsp_restore_data;
  od_sh_dsp_t           dsp_saved;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_flag_in
    assign e1_pred[p] = e1_dec_q[p].pred;
    assign e1_op[p] = e1_dec_q[p].dsp_op;
    assign e1_f_rs1[p] = e1_dec_q[p].rs1;
    assign e1_f_rs2[p] = e1_dec_q[p].rs2;
    assign e1_en[p] = e1_ok[p] && pred_en[p];
  end

  od_flag_pipe u_flag_pipe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .e1_pred_i         (e1_pred),
    .e1_op_i           (e1_op),
    .e1_a_i            (e1_rs1),
    .e1_b_i            (alu_b),
    .e1_rs1_field_i    (e1_f_rs1),
    .e1_rs2_field_i    (e1_f_rs2),
    .e1_enable_o       (pred_en),
    .e1_flag_o         (flag_val),
    .e2_wr_i           (e2_fwr),
    .e2_p1_older_i     (e2_p1_older_q),
    .w_wr_i            (w_fwr),
    .w_p1_older_i      (w_p1_older_q),
    .w_retire_i        (retire_u),
    .csr_flags_we_i    (dspflags_we),
    .csr_stat_we_i     (dspstat_we),
    .csr_wdata_i       (dsp_wdata),
    .csr_flags_rdata_o (dspflags),
    .csr_stat_rdata_o  (dspstat),
    .saved_o           (flags_saved),
    .restore_i         (dsp_restore),
    .restore_data_i    (dsp_restore_data.flags)
  );

  od_branch_unit u_branch_unit (
    .op_i         (e1_dec_q[0].br_op),
    .rs1_i        (e1_rs1[0]),
    .rs2_i        (e1_rs2[0]),
    .pc_i         (e1_dec_q[0].pc),
    .imm_i        (e1_dec_q[0].imm),
    .compressed_i (e1_dec_q[0].compressed),
    .taken_o      (br_taken),
    .next_pc_o    (br_next_pc),
    .link_o       (br_link)
  );

  // Resolution: every instruction in E1 checks the pc the front end predicted after it (a
  // non-branch predicted taken is a mispredict too). The older mispredict wins and squashes
  // the younger instruction of the pair.
  assign is_branch = e1_ok[0] && (e1_dec_q[0].unit == UNIT_BRANCH);
  assign exec_pc[0] = is_branch ? br_next_pc : seq_pc[0];
  assign exec_pc[1] = seq_pc[1];

  // Hardware loops: an instruction at the end of an active body continues at the loop start
  // when it would otherwise continue sequentially; the front end predicted this back edge,
  // so it is checked here like a branch target. An LP.SETUP always redirects to pc + 4 (the
  // front end then fetches the body with the new loop state), unless it traps at W.
  logic                 lp_setup_e1;
  logic                 lp_setup_bad;
  logic                 lp_setup_redirect;
  logic [NUM_SLOTS-1:0] lp_back;
  logic [31:0]          lp_target [NUM_SLOTS];
  logic                 lp_w_setup;
  logic                 lp_w_lock;
  logic                 lp_w_unlock;
  logic                 lp_csr_hit;
  logic [31:0]          lp_csr_rdata;
  logic                 lp_csr_we;
  logic                 lp_w_back;
  logic [31:0]          lp_w_target;
  logic                 lp_flush;
  logic [31:0]          lp_flush_pc;
  logic [31:0]          lp_e1_pc [NUM_SLOTS];
  logic                 commit_flush;      // trap, mret or FENCE.I from od_commit
  logic [31:0]          commit_flush_pc;
  logic                 commit_fence_i;
  logic                 commit_replay;
  logic [HPM_NUM_EVENTS-1:0] hpm_event;  // events of this cycle, for the event counters
  logic [31:0]          lp_w_pc  [NUM_SLOTS];

  assign lp_setup_e1 = e1_ok[0] && (e1_dec_q[0].unit == UNIT_LOOP) &&
                       (e1_dec_q[0].dsp_op.funct3 == 3'b110);
  assign lp_setup_redirect = lp_setup_e1 && !lp_setup_bad;
  assign lp_e1_pc[0] = e1_dec_q[0].pc;
  assign lp_e1_pc[1] = e1_dec_q[1].pc;

  // A cut instruction (CUT_PRED) is refetched from its own pc with prediction suppressed.
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_loop_next
    assign next_pc[p] = e1_refetch_q[p] ? e1_dec_q[p].pc :
                        ((lp_back[p] && (exec_pc[p] == seq_pc[p])) ? lp_target[p] : exec_pc[p]);
  end

  logic [NUM_SLOTS-1:0] refetch;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_resolve
    assign refetch[p] = e1_valid_q[p] && e1_refetch_q[p];
    assign mispredict[p] = refetch[p] ||
                           (e1_ok[p] && ((next_pc[p] != pred_pc[p]) ||
                                         ((p == 0) && lp_setup_redirect)));
  end

  // Stall, kill, flush and redirect: od_pipe_ctrl. A divide or FDIV.S/FSQRT.S waits from the
  // E1 registers and the unit's own state; the refusal from the DTCMs' refusal flops and the
  // E1 load's claims; the access at W from od_serial_access's flop.
  logic serial_active;
  logic div_wait;
  logic fdiv_wait;
  logic lsu_refused;


  assign e1_adv = !e1_stall;

  always_comb begin
    bp_update_o = '0;
    bp_update_o.valid = e1_first && !flush_w && is_branch && !e1_kill[0];
    bp_update_o.pc = e1_dec_q[0].pc;
    bp_update_o.compressed = e1_dec_q[0].compressed;
    bp_update_o.is_cond = !(e1_dec_q[0].br_op inside {BR_JAL, BR_JALR});
    bp_update_o.is_call = (e1_dec_q[0].br_op inside {BR_JAL, BR_JALR}) && e1_dec_q[0].rd_we &&
                          (e1_dec_q[0].rd inside {5'd1, 5'd5});
    bp_update_o.is_ret = (e1_dec_q[0].br_op == BR_JALR) && (e1_dec_q[0].rd == 5'd0) &&
                         (e1_dec_q[0].rs1 inside {5'd1, 5'd5});
    bp_update_o.taken = br_taken;
    bp_update_o.target = br_next_pc;
    bp_update_o.mispredict = mispredict[0];
  end

  // Multiplier (pipe 1): stage 1 in E1, result in E2.
  logic        mul_valid;
  logic [31:0] mul_result;

  assign mul_valid = e1_ok[1] && (e1_dec_q[1].unit == UNIT_MUL);

  od_mul u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (mul_valid),
    .en_i     (e1_adv),
    .op_i     (e1_dec_q[1].mul_op),
    .a_i      (e1_rs1[1]),
    .b_i      (e1_rs2[1]),
    .result_o (mul_result)
  );

  // Divider (pipe 1): holds E1 from its start until its result is taken into E2. A result
  // that completes while the LSU of the partner still holds E1 is kept in div_done_q.
  logic        div_in_e1;
  logic        div_start;
  logic        div_busy;
  logic        div_done;
  logic [31:0] div_result;
  logic        div_done_q;
  logic        div_last;
  logic [31:0] div_result_q;
  logic [31:0] div_value;

  assign div_in_e1 = e1_ok[1] && (e1_dec_q[1].unit == UNIT_DIV);
  assign div_start = div_in_e1 && !div_busy && !div_done_q && !flush_w && !e1_kill[1];
  // The stall uses the divider's registered state only: in its result cycle the divide leaves
  // E1 unless it is killed, and a killed one leaves E1 anyway.
  assign div_wait = div_in_e1 && !div_last && !div_done_q;
  assign div_value = div_done_q ? div_result_q : div_result;

  od_div u_div (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (div_start),
    .kill_i   (flush_w || e1_kill[1]),
    .op_i     (e1_dec_q[1].div_op),
    .a_i      (e1_rs1[1]),
    .b_i      (e1_rs2[1]),
    .busy_o   (div_busy),
    .done_o   (div_done),
    .last_o   (div_last),
    .result_o (div_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_done_q <= 1'b0;
    end else if (flush_w || e1_adv) begin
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

  // FPU (pipe 1). Its E1, E2 and W stages run in step with the pipe, whose E2 and W never
  // stall: a pipelined operation leaves E1 when the pipe advances (kill_e1_i keeps it in E1
  // while the partner holds E1); FDIV.S/FSQRT.S hold E1 (fpu_hold) until their hand-over
  // cycle, and the pair's instruction of pipe 0 waits with them so retirement stays in program
  // order. Should the partner still hold E1 after the hand-over, stall_i keeps the hand-over
  // state (the unit's E2 and W are empty by then: nothing younger entered it). A younger
  // FPU operation paired with a mispredicting older instruction is cancelled at once
  // (kill_e1_i); a flush at W cancels all three stages (kill_i). The W result is the pipe-1 W
  // result (FP or integer register), its flags accrue in fflags when it retires.
  logic        fpu_valid;
  logic        fpu_divsqrt;
  logic        fpu_ready;
  logic        fpu_hold;
  logic        fpu_kill_e1;
  logic        fpu_stall;
  logic [2:0]  fpu_rm;
  logic        fpu_out_valid;
  logic [31:0] fpu_result;
  logic [4:0]  fpu_fflags;
  logic        fpu_out_int;

  assign fpu_valid = e1_ok[1] && (e1_dec_q[1].unit == UNIT_FPU);
  assign fpu_divsqrt = e1_dec_q[1].fpu_op inside {FPU_DIV, FPU_SQRT};
  // Dynamic rounding: frm is the value in program order (issue holds the instruction in D
  // while a CSR instruction on frm or fcsr is in flight) and legal (checked in D).
  assign fpu_rm = (e1_dec_q[1].fp_rm == 3'b111) ? frm : e1_dec_q[1].fp_rm;
  assign fpu_hold = fpu_valid && !fpu_ready;
  assign fdiv_wait = fpu_hold;
  assign fpu_kill_e1 = e1_kill[1] || irq_e1_kill || (!e1_adv && !fpu_divsqrt);
  assign fpu_stall = fpu_valid && fpu_divsqrt && fpu_ready && !e1_adv;

  od_fpu u_fpu (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .in_valid_i   (fpu_valid),
    .in_ready_o   (fpu_ready),
    .op_i         (e1_dec_q[1].fpu_op),
    .rm_i         (fpu_rm),
    .a_i          (e1_rs1[1]),
    .b_i          (e1_rs2[1]),
    .c_i          (e1_rs3[1]),
    .kill_i       (flush_w),
    .kill_e1_i    (fpu_kill_e1),
    .stall_i      (fpu_stall),
    .out_valid_o  (fpu_out_valid),
    .out_result_o (fpu_result),
    .out_fflags_o (fpu_fflags),
    .out_int_o    (fpu_out_int)
  );

  // Load-store unit (pipe 0)
  logic          lsu_valid;
  logic          lsu_live;
  logic          lsu_exc;
  logic          lsu_replay;
  logic          lsu_serial;
  logic          lsu_periph;
  od_exc_cause_e lsu_cause;
  logic [31:0]   lsu_addr;
  logic [3:0]    lsu_be;
  logic [31:0]   lsu_lane_data;
  logic [31:0]   lsu_rdata;
  logic [31:0]   lsu_word;
  logic          lsu_err;
  logic          w_commit;
  logic          pmp_ld_fault;
  logic          pmp_st_fault;
  logic          pmp_csr_hit;
  logic [31:0]   pmp_csr_rdata;
  logic          pmp_csr_we;

  logic          lsu_ptr;
  logic [31:0]   lsu_tval;
  logic [31:0]   lsu_word_y;
  logic [31:0]   agu_addr_x;
  logic [31:0]   agu_addr_x_early;
  logic [31:0]   agu_addr_y;
  logic [31:0]   agu_pget;

  assign lsu_valid = e1_en[0] && (e1_dec_q[0].unit == UNIT_LSU);
  assign lsu_live = e1_ok[0] && (e1_dec_q[0].unit == UNIT_LSU);
  assign lsu_ptr = (e1_dec_q[0].amode != AMODE_BASE_IMM);

  // Pointer registers and address modes (pipe 0)
  od_agu u_agu (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .e1_access_i (lsu_valid && lsu_ptr),
    .e1_cfg_i    (e1_en[0] && (e1_dec_q[0].unit == UNIT_AGU)),
    .e1_sub_i    (e1_dec_q[0].dsp_op.sub),
    .e1_amode_i  (e1_dec_q[0].amode),
    .e1_dual_i   (e1_dec_q[0].mem_dual),
    .e1_ptr_x_i  (e1_dec_q[0].ptr_x),
    .e1_ptr_y_i  (e1_dec_q[0].ptr_y),
    .e1_rs1_i    (e1_rs1[0]),
    .e1_rs2_i    (e1_rs2[0]),
    .e1_adv_i    (e1_adv),
    .e1_fire_i   (e1_adv && !flush_w && !e1_kill[0]),
    .e1_addr_x_o (agu_addr_x),
    .e1_addr_x_early_o (agu_addr_x_early),
    .e1_addr_y_o (agu_addr_y),
    .e1_pget_o   (agu_pget),
    .w_retire_i  (retire_u[0]),
    .flush_i     (flush_w)
  );

  od_lsu #(
    .Cfg       (Cfg),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_lsu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e1_live_i        (lsu_live),
    .e1_valid_i       (lsu_valid),
    .e1_stall_i       (e1_stall),
    .e1_kill_i        (flush_w || e1_kill[0]),
    .e1_store_i       (e1_dec_q[0].mem_store),
    .e1_size_i        (e1_dec_q[0].mem_size),
    .e1_unsigned_i    (e1_dec_q[0].mem_unsigned),
    .e1_base_i        (e1_rs1[0]),
    .e1_imm_i         (e1_dec_q[0].imm),
    .e1_ptr_i         (lsu_ptr),
    .e1_ptr_early_i   (lsu_ptr && (e1_dec_q[0].amode != AMODE_PTR_IDX)),
    .e1_ptr_addr_i    (agu_addr_x),
    .e1_ptr_early_addr_i (agu_addr_x_early),
    .e1_dual_i        (e1_dec_q[0].mem_dual),
    .e1_addr_y_i      (agu_addr_y),
    .e1_store_data_i  (e1_rs2[0]),
    .e1_refused_o     (lsu_refused),
    .e1_exc_o         (lsu_exc),
    .e1_cause_o       (lsu_cause),
    .e1_addr_o        (lsu_addr),
    .e1_tval_o        (lsu_tval),
    .e1_be_o          (lsu_be),
    .e1_lane_data_o   (lsu_lane_data),
    .e1_replay_o      (lsu_replay),
    .e1_serial_o      (lsu_serial),
    .e1_periph_o      (lsu_periph),
    .e2_rdata_o       (lsu_rdata),
    .e2_word_o        (lsu_word),
    .e2_err_o         (lsu_err),
    .e2_word_y_o      (lsu_word_y),
    .w_commit_i       (w_commit),
    .flush_i          (flush_w),
    .biu_wr_pending_i (biu_wr_pending_i),
    .sb_empty_o       (sb_empty),
    .sb_full_o        (sb_full),
    .sb_almost_full_o (sb_almost_full),
    .xdtcm_req_o      (xdtcm_req_o),
    .xdtcm_rsp_i      (xdtcm_rsp_i),
    .xclaim_o         (xdtcm_claim_o),
    .xrefuse_i        (xdtcm_refuse_i),
    .ydtcm_req_o      (ydtcm_req_o),
    .ydtcm_rsp_i      (ydtcm_rsp_i),
    .yclaim_o         (ydtcm_claim_o),
    .yrefuse_i        (ydtcm_refuse_i),
    .pmp_ld_fault_i   (pmp_ld_fault),
    .pmp_st_fault_i   (pmp_st_fault)
  );

  // DSP datapath of pipe 1: SIMD in E1, MAC unit over E1, E2 and W
  logic [31:0]      simd_result;
  logic             simd_sat;
  logic [31:0]      mac_gpr;
  logic             mac_z;
  logic             mac_n;
  logic             mac_v;
  logic [ACC_W-1:0] acc [NUM_ACC];
  logic [ACC_W-1:0] acc_restore_data [NUM_ACC];

  for (genvar i = 0; i < NUM_ACC; i++) begin : gen_acc_restore
    assign acc_restore_data[i] = dsp_restore_data.acc[i];
  end

  od_dsp_pipe u_dsp_pipe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e1_mac_i         (e1_en[1] && (e1_dec_q[1].unit == UNIT_MAC) && !e1_kill[1] && !flush_w),
    .e1_op_i          (e1_dec_q[1].dsp_op),
    .e1_acc_dst_i     (e1_dec_q[1].acc_dst),
    .e1_acc_src_i     (e1_dec_q[1].acc_src),
    .e1_rs1_field_i   (e1_dec_q[1].rs1),
    .e1_rs2_field_i   (e1_dec_q[1].rs2),
    .e1_a_i           (e1_rs1[1]),
    .e1_b_i           (e1_rs2[1]),
    .e1_adv_i         (e1_adv),
    .e1_simd_result_o (simd_result),
    .e1_simd_sat_o    (simd_sat),
    .flush_i          (flush_w),
    .w_valid_i        (w_valid_q[1]),
    .w_retire_i       (retire_u[1]),
    .w_gpr_o          (mac_gpr),
    .w_z_o            (mac_z),
    .w_n_o            (mac_n),
    .w_v_o              (mac_v),
    .acc_o              (acc),
    .acc_restore_i      (dsp_restore),
    .acc_restore_data_i (acc_restore_data)
  );

  // State the shadow stack saves on interrupt entry: loop registers, branch file, accumulators.
  od_hwloop_pkg::od_lp_set_t lp_arch;

  always_comb begin
    dsp_saved.lp = lp_arch;
    dsp_saved.flags = flags_saved;
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      dsp_saved.acc[i] = acc[i];
    end
  end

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
    assign d = e1_dec_q[p];
    assign exc = e1_exc_q[p] || ((p == 0) && (lsu_exc || lp_setup_bad));
    // A DTCM access; an access outside the TCMs is performed at W (serial).
    assign mem = (p == 0) && lsu_valid && !lsu_exc && !lsu_serial;
    assign act = !exc && pred_en[p];
    assign ser = (p == 0) && lsu_valid && lsu_serial;

    always_comb begin
      unique case (d.unit)
        UNIT_ALU:    result = alu_result[p];
        UNIT_BRANCH: result = br_link;
        UNIT_DIV:    result = div_value;
        UNIT_SIMD:   result = simd_result;
        UNIT_AGU:    result = agu_pget;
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
      // Flags of E1 results; loads and MAC-unit instructions get theirs in E2 and W.
      e2_d[p].fwr.sflag_we = act && d.flag_we;
      e2_d[p].fwr.sflag_idx = d.flag_dst;
      e2_d[p].fwr.sflag_val = flag_val[p];
      e2_d[p].fwr.dflags_we = act && d.dflags_we;
      e2_d[p].fwr.z = (result == '0);
      e2_d[p].fwr.n = result[31];
      e2_d[p].fwr.v = (d.unit == UNIT_SIMD) && simd_sat;
      e2_d[p].exc = exc;
      e2_d[p].cause = e1_exc_q[p] ? e1_cause_q[p] : (lsu_exc ? lsu_cause : EXC_HWLOOP_SETUP);
      e2_d[p].tval = (e1_exc_q[p] || lsu_exc) ? (e1_exc_q[p] ? e1_tval_q[p] : lsu_tval) : '0;
      e2_d[p].next_pc = next_pc[p];
      e2_d[p].loop_act = act && (d.unit == UNIT_LOOP);
      e2_d[p].sys_op = d.sys_op;
      e2_d[p].csr_op = d.csr_op;
      e2_d[p].csr_addr = d.csr_addr;
      // CSRRWI/CSRRSI/CSRRCI (funct3[2]) take the rs1 field as a zero-extended immediate.
      e2_d[p].csr_wdata = d.instr[14] ? {27'h0, d.instr[19:15]} : e1_rs1[p];
      e2_d[p].csr_write = (d.csr_op == CSR_RW) || (d.instr[19:15] != 5'd0);
      e2_d[p].rs1_addr = d.rs1_used ? d.rs1 : 5'd0;
      e2_d[p].rs2_addr = d.rs2_used ? d.rs2 : 5'd0;
      e2_d[p].rs1_rdata = d.rs1_used ? e1_rs1[p] : 32'h0;
      e2_d[p].rs2_rdata = d.rs2_used ? e1_rs2[p] : 32'h0;
      e2_d[p].mem_addr = lsu_addr;
      e2_d[p].mem_rmask = (mem && !d.mem_store) ? lsu_be : 4'h0;
      e2_d[p].mem_wmask = (mem && d.mem_store) ? lsu_be : 4'h0;
      e2_d[p].mem_wdata = ((mem || ser) && d.mem_store) ? lsu_lane_data : 32'h0;
      e2_d[p].replay = (p == 0) && mem && lsu_replay;
      e2_d[p].serial = ser;
      e2_d[p].periph = lsu_periph;
      e2_d[p].mem_size = d.mem_size;
      e2_d[p].mem_unsigned = d.mem_unsigned;
      if (ser) begin
        e2_d[p].mem_rmask = d.mem_store ? 4'h0 : lsu_be;
        e2_d[p].mem_wmask = d.mem_store ? lsu_be : 4'h0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= '0;
      e2_p1_older_q <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
        e2_valid_q[p] <= e1_valid_q[p] && e1_adv && !flush_w && !e1_kill[p] && !e1_refetch_q[p];
      end
      if (e1_adv) begin
        e2_p1_older_q <= e1_p1_older_q;
      end
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_regs
    always_ff @(posedge clk_i) begin
      if (e1_adv && e1_valid_q[p]) begin
        e2_q[p] <= e2_d[p];
      end
    end
    assign e2_fwr[p] = e2_valid_q[p] ? e2_q[p].fwr : '0;
  end

  // ------------------------------------------------------------------------------------------
  // E2 -> W: load data, its flags and its precise fault (pipe 0), MUL result (pipe 1)
  // ------------------------------------------------------------------------------------------
  od_ex_t w_d[NUM_SLOTS];

  always_comb begin
    w_d[0] = e2_q[0];
    w_d[1] = e2_q[1];
    if (e2_q[0].load) begin
      w_d[0].result = lsu_rdata;
      w_d[0].result2 = lsu_word_y;
      w_d[0].mem_rdata = lsu_word;
      w_d[0].fwr.z = (lsu_rdata == '0);
      w_d[0].fwr.n = lsu_rdata[31];
      w_d[0].fwr.v = 1'b0;
      if (lsu_err) begin
        w_d[0].exc = 1'b1;
        w_d[0].cause = EXC_LOAD_ACCESS;
        w_d[0].tval = e2_q[0].mem_addr;
        w_d[0].rd_we = 1'b0;
        w_d[0].frd_we = 1'b0;
        w_d[0].rd2_we = 1'b0;
        w_d[0].fwr = '0;
        w_d[0].mem_rmask = 4'h0;
      end
    end
    if (e2_q[1].unit == UNIT_MUL) begin
      w_d[1].result = mul_result;
    end
  end

  // An access outside the TCMs that has not completed stays in W (ser_hold); the flush of its
  // first held cycle empties E2, so nothing else enters W meanwhile.
  logic ser_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= '0;
      w_p1_older_q <= 1'b0;
    end else if (ser_hold) begin
      w_valid_q <= 2'b01;
      w_p1_older_q <= 1'b0;
    end else begin
      w_valid_q <= flush_w ? '0 : e2_valid_q;
      w_p1_older_q <= e2_p1_older_q;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_w_regs
    always_ff @(posedge clk_i) begin
      if (e2_valid_q[p] && !ser_hold) begin
        w_reg_q[p] <= w_d[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: loads and stores outside the TCMs (od_serial_access)
  // ------------------------------------------------------------------------------------------
  logic        ser_valid;
  logic        ser_first;
  logic        ser_complete;
  logic [31:0] ser_rdata;
  logic [31:0] ser_word;
  logic        ser_err;

  assign ser_valid = w_valid_q[0] && w_reg_q[0].serial && !w_reg_q[0].exc;

  od_serial_access #(
    .req_t (tcm_req_t),
    .rsp_t (tcm_rsp_t)
  ) u_serial_access (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .w_valid_i    (ser_valid),
    .w_store_i    (w_reg_q[0].mem_wmask != 4'h0),
    .w_periph_i   (w_reg_q[0].periph),
    .w_addr_i     (w_reg_q[0].mem_addr),
    .w_size_i     (w_reg_q[0].mem_size),
    .w_unsigned_i (w_reg_q[0].mem_unsigned),
    .w_be_i       (w_reg_q[0].mem_wmask | w_reg_q[0].mem_rmask),
    .w_wdata_i    (w_reg_q[0].mem_wdata),
    .hold_o       (ser_hold),
    .first_o      (ser_first),
    .active_o     (serial_active),
    .complete_o   (ser_complete),
    .rdata_o      (ser_rdata),
    .word_o       (ser_word),
    .err_o        (ser_err),
    .periph_req_o (periph_req_o),
    .periph_rsp_i (periph_rsp_i),
    .biu_req_o    (biu_req_o),
    .biu_rsp_i    (biu_rsp_i)
  );

  // The W view: a completing load takes its data, flags and precise fault here.
  always_comb begin
    w_q[0] = w_reg_q[0];
    w_q[1] = w_reg_q[1];
    if (ser_valid && ser_complete && (w_reg_q[0].mem_rmask != 4'h0)) begin
      w_q[0].result = ser_rdata;
      w_q[0].mem_rdata = ser_word;
      w_q[0].fwr.z = (ser_rdata == '0);
      w_q[0].fwr.n = ser_rdata[31];
      w_q[0].fwr.v = 1'b0;
      if (ser_err) begin
        w_q[0].exc = 1'b1;
        w_q[0].cause = EXC_LOAD_ACCESS;
        w_q[0].tval = w_reg_q[0].mem_addr;
        w_q[0].rd_we = 1'b0;
        w_q[0].frd_we = 1'b0;
        w_q[0].fwr = '0;
        w_q[0].mem_rmask = 4'h0;
      end
    end
  end

  // W results offered to forwarding: the MAC unit's, never the FPU's.
  assign w_result_fwd[0] = w_q[0].result;
  assign w_result_fwd[1] = (w_q[1].unit == UNIT_MAC) ? mac_gpr : w_q[1].result;

  // W results and flags: a MAC-unit instruction in pipe 1 takes them from the MAC unit.
  always_comb begin
    w_result[0] = w_q[0].result;
    w_result[1] = w_q[1].result;
    if (w_q[1].unit == UNIT_MAC) begin
      w_result[1] = mac_gpr;
    end else if (w_q[1].unit == UNIT_FPU) begin
      w_result[1] = fpu_result;
    end
    w_fwr[0] = w_valid_q[0] ? w_q[0].fwr : '0;
    w_fwr[1] = w_valid_q[1] ? w_q[1].fwr : '0;
    if (w_q[1].unit == UNIT_MAC) begin
      w_fwr[1].z = mac_z;
      w_fwr[1].n = mac_n;
      w_fwr[1].v = mac_v;
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: exceptions, retirement, CSRs, trap entry (od_commit)
  // ------------------------------------------------------------------------------------------
  od_priv_e             priv;
  logic [31:0]          csr_rdata;
  logic [31:0]          trap_pc;
  logic [31:0]          mepc;
  logic                 trap;
  logic [NUM_SLOTS-1:0] retire;
  logic [NUM_SLOTS-1:0] trapped;
  logic                 mret;
  logic                 fpu_accrue;     // the FP instruction of pipe 1 retires: accrue fflags

  assign fpu_accrue = retire[1] && (w_q[1].unit == UNIT_FPU);
  logic                 lp_clear;
  logic                 entry;
  logic [31:0]          entry_cause;
  logic [IRQ_PRIO_W-1:0] entry_level;

  od_commit #(
    .Cfg(Cfg)
  ) u_commit (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hwloop_hit_i   (lp_csr_hit),
    .hwloop_rdata_i (lp_csr_rdata),
    .hwloop_we_o    (lp_csr_we),
    .pmp_hit_i      (pmp_csr_hit),
    .pmp_rdata_i    (pmp_csr_rdata),
    .pmp_we_o       (pmp_csr_we),
    .w_i           (w_q),
    .w_valid_i     (w_valid_q),
    .w_p1_older_i  (w_p1_older_q),
    .w_hold_i      (ser_hold),
    .w_hold_first_i(ser_first),
    .w_serial_done_i(ser_valid && ser_complete && serial_active),
    .retire_o      (retire),
    .trapped_o     (trapped),
    .trap_o        (trap),
    .mret_o        (mret),
    .flush_o       (commit_flush),
    .flush_pc_o    (commit_flush_pc),
    .fence_i_o     (commit_fence_i),
    .replay_o      (commit_replay),
    .trap_pc_o     (trap_pc),
    .mepc_o        (mepc),
    .csr_rdata_o   (csr_rdata),
    .priv_o        (priv),
    .dspstat_i     (dspstat),
    .dspflags_i    (dspflags),
    .dspstat_we_o  (dspstat_we),
    .dspflags_we_o (dspflags_we),
    .dsp_wdata_o   (dsp_wdata),
    .fflags_acc_valid_i (fpu_accrue),
    .fflags_acc_i  (fpu_fflags),
    .frm_o         (frm),
    .lp_flush_i         (lp_flush),
    .lp_flush_pc_i      (lp_flush_pc),
    .irq_valid_i        (irq_valid_i && !dbg_irq_mask),
    .irq_id_i           (irq_id_i),
    .irq_level_i        (irq_level_i),
    .irq_cur_level_o    (irq_cur_level_o),
    .irq_ack_o          (irq_ack_o),
    .irq_ack_id_o       (irq_ack_id_o),
    .irq_done_o         (irq_done_o),
    .irq_done_id_o      (irq_done_id_o),
    .dsp_i              (dsp_saved),
    .dsp_restore_o      (dsp_restore),
    .dsp_restore_data_o (dsp_restore_data),
    .lp_clear_o         (lp_clear),
    .hpm_event_i        (hpm_event),
    .entry_o            (entry),
    .entry_cause_o      (entry_cause),
    .entry_level_o      (entry_level)
  );

  assign w_commit = retire[0] && w_q[0].store;

  // ------------------------------------------------------------------------------------------
  // PMP: CSRs at W, load and store checks in E1, fetch-line check in F2
  // ------------------------------------------------------------------------------------------
  od_pmp #(
    .Cfg(Cfg)
  ) u_pmp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .csr_addr_i  (w_q[0].csr_addr),
    .csr_we_i    (pmp_csr_we),
    .csr_wdata_i (dsp_wdata),
    .csr_rdata_o (pmp_csr_rdata),
    .csr_hit_o   (pmp_csr_hit),
    .priv_i      (priv),
    .if_addr_i   (pmp_if_addr_i),
    .if_fault_o  (pmp_if_fault_o),
    .ld_addr_i   (lsu_addr),
    .ld_size_i   (e1_dec_q[0].mem_size),
    .ld_fault_o  (pmp_ld_fault),
    .st_addr_i   (lsu_addr),
    .st_size_i   (e1_dec_q[0].mem_size),
    .st_fault_o  (pmp_st_fault)
  );

  // LP.SETUP, LB.LOCK and LB.UNLOCK commit at W; LB control and writes of the loop CSRs
  // refetch the next instruction so that fetch sees the new loop and lock state. They never
  // coincide with a trap, mret or FENCE.I (all of them are pipe-0 instructions).
  assign lp_w_setup = retire[0] && w_q[0].loop_act && (w_q[0].insn[14:12] == 3'b110);
  assign lp_w_lock = retire[0] && w_q[0].loop_act && (w_q[0].insn[14:12] == 3'b111) &&
                     (w_q[0].insn[27:25] == 3'd0);
  assign lp_w_unlock = retire[0] && w_q[0].loop_act && (w_q[0].insn[14:12] == 3'b111) &&
                       (w_q[0].insn[27:25] == 3'd1);
  assign lp_flush = lp_w_lock || lp_w_unlock || lp_csr_we;
  // LB.LOCK and LB.UNLOCK pair: when a younger pipe-1 instruction retires with them, the
  // refetch starts after it.
  assign lp_flush_pc = (retire[1] && !w_p1_older_q) ? w_q[1].next_pc :
                       (lp_w_back ? lp_w_target : w_q[0].next_pc);
  assign flush_w = commit_flush || lp_flush;

  assign flush_w_pc = lp_flush ? lp_flush_pc : commit_flush_pc;
  assign lp_w_pc[0] = w_q[0].pc;
  assign lp_w_pc[1] = w_q[1].pc;

  od_hwloop u_hwloop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .e1_older_i        (e1_p1_older_q),
    .e1_valid_i        (e1_ok),
    .e1_pc_i           (lp_e1_pc),
    .e1_setup_i        (lp_setup_e1 && pred_en[0]),
    .e1_setup_idx_i    (e1_dec_q[0].hwloop_idx),
    .e1_setup_offset_i (e1_dec_q[0].imm),
    .e1_setup_count_i  (e1_rs1[0]),
    .e1_setup_bad_o    (lp_setup_bad),
    .e1_back_o         (lp_back),
    .e1_target_o       (lp_target),
    .e1_adv_i          (e1_adv),
    .e1_kill_i         (e1_kill),
    .w_older_i         (w_p1_older_q),
    .w_retire_i        (retire),
    .w_pc_i            (lp_w_pc),
    .w_setup_i         (lp_w_setup),
    .w_setup_idx_i     (w_q[0].insn[7]),
    .w_setup_offset_i  ({23'h0, w_q[0].insn[27:20], 1'b0}),
    .w_setup_count_i   (w_q[0].rs1_rdata),
    .w_lb_lock_i       (lp_w_lock),
    .w_lb_unlock_i     (lp_w_unlock),
    .csr_addr_i        (w_q[0].csr_addr),
    .csr_hit_o         (lp_csr_hit),
    .csr_rdata_o       (lp_csr_rdata),
    .csr_we_i          (lp_csr_we),
    .csr_wdata_i       (dsp_wdata),
    .w_back_o          (lp_w_back),
    .w_target_o        (lp_w_target),
    .flush_i           (flush_w),
    .arch_o             (lp_arch),
    .irq_clear_i        (lp_clear),
    .irq_restore_i      (dsp_restore),
    .irq_restore_data_i (dsp_restore_data.lp),
    .restore_o         (lp_restore_o),
    .lb_lock_on_fill_o (lb_lock_on_fill_o),
    .lb_unlock_all_o   (lb_unlock_all_o)
  );

  // Register file writes; the third port is the second destination of the dual X/Y load.
  logic [31:0] w_rd_data[NUM_SLOTS];
  logic        trapped_u[NUM_SLOTS];
  logic        rd_we_u[NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_rf_write
    assign retire_u[p] = retire[p];
    assign trapped_u[p] = trapped[p];
    assign rd_we_u[p] = rf_we[p];
    assign w_rd_data[p] = (w_q[p].unit == UNIT_CSR) ? csr_rdata : w_result[p];
    assign rf_we[p] = retire[p] && w_q[p].rd_we;
    assign rf_waddr[p] = w_q[p].rd;
    assign rf_wdata[p] = w_rd_data[p];
  end
  assign rf_we[2] = retire[0] && w_q[0].rd2_we;

  // FP register file writes: FLW data of pipe 0, FPU result of pipe 1.
  logic frd_we_u[NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_frf_write
    assign frf_we[p] = retire[p] && w_q[p].frd_we;
    assign frf_waddr[p] = w_q[p].rd;
    assign frf_wdata[p] = w_result[p];
    assign frd_we_u[p] = frf_we[p];
  end
  assign rf_waddr[2] = w_q[0].rd2;
  assign rf_wdata[2] = w_q[0].result2;

  // ------------------------------------------------------------------------------------------
  // Debug run control: halt at an instruction boundary, resume, step, breakpoints, GPR access
  // ------------------------------------------------------------------------------------------
  logic                 dbg_idle;
  logic                 dbg_redirect;
  logic [31:0]          dbg_redirect_pc;
  logic                 d_valid_u [NUM_SLOTS];
  logic [31:0]          d_pc_u [NUM_SLOTS];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_dbg_d
    assign d_valid_u[i] = instr_i[i].valid;
    assign d_pc_u[i] = instr_i[i].pc;
  end

  assign dbg_idle = (e1_valid_q == '0) && (e2_valid_q == '0) && (w_valid_q == '0) && sb_empty &&
                    !biu_wr_pending_i && !flush_w && !e1_redirect && !serial_active;

  od_dbg_ctrl #(
    .NumBp(Cfg.dbg_breakpoints)
  ) u_dbg_ctrl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .halt_req_i    (dbg_halt_req_i),
    .resume_req_i  (dbg_resume_req_i),
    .step_req_i    (dbg_step_req_i),
    .halted_o      (dbg_halted_o),
    .halted_pc_o   (dbg_halted_pc_o),
    .halt_cause_o  (dbg_halt_cause_o),
    .halt_index_o  (dbg_halt_index_o),
    .bp_addr_i     (dbg_bp_addr_i),
    .bp_en_i       (dbg_bp_en_i),
    .d_valid_i     (d_valid_u),
    .d_pc_i        (d_pc_u),
    .issue_count_i (issue_count),
    .d_block_o     (dbg_block),
    .d_single_o    (dbg_single),
    .idle_i        (dbg_idle),
    .irq_mask_o    (dbg_irq_mask),
    .redirect_o    (dbg_redirect),
    .redirect_pc_o (dbg_redirect_pc),
    .reg_req_i     (dbg_reg_req_i),
    .reg_we_i      (dbg_reg_we_i),
    .reg_space_i   (dbg_reg_space_i),
    .reg_addr_i    (dbg_reg_addr_i),
    .reg_wdata_i   (dbg_reg_wdata_i),
    .reg_rdata_o   (dbg_reg_rdata_o),
    .reg_ack_o     (dbg_reg_ack_o),
    .reg_err_o     (dbg_reg_err_o),
    .gpr_raddr_o   (rf_raddr[4]),
    .gpr_rdata_i   (rf_rdata[4]),
    .gpr_we_o      (rf_we[3]),
    .gpr_waddr_o   (rf_waddr[3]),
    .gpr_wdata_o   (rf_wdata[3])
  );

  // ------------------------------------------------------------------------------------------
  // Front-end redirect: W has priority over E1 (it is older).
  // ------------------------------------------------------------------------------------------

  assign sleeping_o = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Stall, kill, flush and redirect
  // ------------------------------------------------------------------------------------------
  od_pipe_ctrl u_pipe_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .div_wait_i       (div_wait),
    .fdiv_wait_i      (fdiv_wait),
    .refused_i        (lsu_refused),
    .serial_wait_i    (serial_active),
    .e1_mispredict_i  (mispredict),
    .e1_refetch_i     (refetch),
    .e1_next_pc_i     (next_pc),
    .e1_p1_older_i    (e1_p1_older_q),
    .w_flush_i        (flush_w),
    .w_flush_pc_i     (flush_w_pc),
    .w_fence_i_i      (commit_fence_i),
    .w_replay_i       (commit_replay),
    .w_retire_i       (retire),
    .dbg_redirect_i   (dbg_redirect),
    .dbg_redirect_pc_i(dbg_redirect_pc),
    .d_empty_i        (ev_empty),
    .d_load_use_i     (ev_load_use),
    .d_mul_use_i      (ev_mul_use),
    .d_other_dep_i    (ev_other_dep),
    .d_sb_full_i      (ev_sb_full),
    .d_pair_refused_i (ev_pair_refused),
    .e1_stall_o       (e1_stall),
    .e1_first_o       (e1_first),
    .e1_redirect_o    (e1_redirect),
    .e1_kill_o        (e1_kill),
    .d_squash_o       (d_squash),
    .redirect_o       (redirect_o),
    .hpm_event_o      (hpm_event)
  );

  // ------------------------------------------------------------------------------------------
  // Retirement port
  // ------------------------------------------------------------------------------------------
  od_retire u_retire (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .w_i          (w_q),
    .w_p1_older_i (w_p1_older_q),
    .retire_i     (retire_u),
    .trapped_i    (trapped_u),
    .rd_we_i      (rd_we_u),
    .rd_wdata_i   (w_rd_data),
    .rd2_we_i     (rf_we[2]),
    .frd_we_i     (frd_we_u),
    .frd_wdata_i  (frf_wdata),
    .trap_i       (trap),
    .trap_pc_i    (trap_pc),
    .mret_i       (mret),
    .mepc_i       (mepc),
    .priv_i       (priv),
    .entry_i      (entry),
    .entry_cause_i(entry_cause),
    .entry_level_i(entry_level),
    .rvfi_o       (rvfi_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // The issue count never exceeds what the align unit presents.
  a_issue_le_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_count_o <= 2'(instr_i[0].valid) + 2'(instr_i[1].valid)));
  // Nothing issues while E1 stalls or D is squashed after a redirect.
  a_no_issue_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_stall || d_squash) || (issue_count_o == 2'd0)));
  // A replaying load and a held access never retire; an instruction that does not enter E2
  // (a refetch) never reaches W.
  a_replay_no_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(retire[0] && (w_q[0].replay || ser_hold))));
  // A lone instruction in a stage sits in the pipe its order bit names.
  a_e1_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_q == 2'b10) || e1_p1_older_q));
  a_w_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_valid_q == 2'b10) || w_p1_older_q));
  // The divider runs only for the DIV in E1.
  a_div_busy_in_e1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!div_busy || div_in_e1 || flush_w));
  // Pipe 1 never holds a store, so allocation and branch resolution never share a cycle.
  a_store_pipe0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_q[1] && (e1_dec_q[1].unit inside {UNIT_LSU, UNIT_BRANCH, UNIT_CSR,
                                                  UNIT_SYS, UNIT_AGU}))));
  // The two instructions of a W pair never write the same static flag.
  // The FPU delivers in W exactly for the FPU instruction of pipe 1 in W.
  a_fpu_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fpu_out_valid == (w_valid_q[1] && (w_q[1].unit == UNIT_FPU))));
  a_fpu_int_dest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!fpu_out_valid || (fpu_out_int == !w_q[1].frd_we) || !(w_q[1].rd_we || w_q[1].frd_we)));
  // FP results are written only by FLW (pipe 0) and the FPU (pipe 1).
  a_frd_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((!frf_we[0] || w_q[0].load) && (!frf_we[1] || (w_q[1].unit == UNIT_FPU))));
  a_sflag_pair_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_fwr[0].sflag_we && w_fwr[1].sflag_we) || (w_fwr[0].sflag_idx != w_fwr[1].sflag_idx)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
