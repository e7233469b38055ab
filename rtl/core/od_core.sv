// od_core: back end of the Omaha-DSP pipeline (D, E1, E2, W) and the units that span stages.
//
// od_stage_d: decode, register files, issue (issue_count_o to the align unit in the same cycle),
// the E1 registers with the branch targets formed in D. od_stage_e1: forwarding, the ALUs, branch
// resolution, MUL, DIV, FPU and DSP pipe, the E2 registers. od_mem_pipe: AGU and LSU of pipe 0.
// od_stage_w: the E2-to-W step, the W registers, accesses outside the TCMs, od_commit, the
// register-file writes and the retirement port (rvfi_o reports the instructions that left W in the
// previous cycle). Here: od_pipe_ctrl (stall, kill, flush, redirect_o), od_hwloop (loop state at E1
// and W), od_pmp (CSRs at W, load and store checks in E1, fetch-line check in F2 through pmp_if_*),
// od_dbg_ctrl (halt, resume, step, breakpoints, EBREAK and watchpoint halts, GPR port, instruction
// injection) and od_debug_watch (watchpoint compare in E2). Latencies: ALU, SIMD, flag results: no
// stall; load, MUL, ACC.EXT results and the dynamic flags of loads and MAC-unit instructions: one
// stall at distance 1; MAC to MAC on one accumulator: none; CSR read and FPU results: two. A
// mispredict in E1 redirects the front end in the same cycle, a flush from W likewise; the front
// end registers the redirect. Handshakes: the DTCM claims and the E1 stall come from flops;
// accesses outside the DTCMs issue from E2 or W and wait at W from flops. WFI waits for an
// interrupt in od_commit, which drives sleeping_o.
module od_core
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned LbCntW = od_clog2(Cfg.lb_lines + 1)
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
  output tcm_req_t        xdtcm_next_req_o,  // second read port: the next row of a load
  input  tcm_rsp_t        xdtcm_next_rsp_i,
  output logic [Cfg.tcm_banks-1:0] xdtcm_claim_o,   // banks the core may use (from flops)
  input  logic [Cfg.tcm_banks-1:0] xdtcm_refuse_i,  // registered refusal (slave's slot)
  output tcm_req_t        ydtcm_req_o,
  input  tcm_rsp_t        ydtcm_rsp_i,
  output tcm_req_t        ydtcm_next_req_o,
  input  tcm_rsp_t        ydtcm_next_rsp_i,
  output logic [Cfg.tcm_banks-1:0] ydtcm_claim_o,
  input  logic [Cfg.tcm_banks-1:0] ydtcm_refuse_i,
  // hardware loops and loop buffer: loop state loaded by the front end with every redirect,
  // loop-buffer control (LBCTL) and the loop buffer's count of locked lines
  output od_hwloop_pkg::od_lp_set_t lp_restore_o,
  output logic            lb_lock_on_fill_o,
  output logic            lb_unlock_all_o,
  output logic            lb_nofill_o,
  input  logic [LbCntW-1:0] lb_locked_i,
  // core-local peripheral registers (interrupt controller)
  output tcm_req_t        periph_req_o,
  input  tcm_rsp_t        periph_rsp_i,
  // ITCM core port, data side (loads in E2 or W, stores drained from the write queue)
  output tcm_req_t        itcm_req_o,
  input  tcm_rsp_t        itcm_rsp_i,
  // bus interface unit, data side (AXI loads, stores drained from the write queue)
  output od_biu_req_t     biu_req_o,
  output logic            fetch_priv_m_o,    // fetch runs in machine mode
  input  tcm_rsp_t        biu_rsp_i,
  input  logic            biu_wr_pending_i,
  output logic            biu_abandon_o,     // the outstanding data read is abandoned
  output logic [15:0]     busto_o,           // BUSTO: data-read timeout in cycles
  // PMP check of the fetch line in F2: fault bit k for the 4 bytes at line + 4k
  input  logic [31:0]     pmp_if_addr_i,
  output logic [1:0]      pmp_if_fault_o,
  // interrupt controller
  input  logic                  irq_valid_i,
  input  logic [IRQ_ID_W-1:0]   irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  input  logic [31:0]           irq_handler_i,     // the winner's handler table entry
  input  logic                  irq_handler_en_i,
  input  logic                  irq_pending_i,     // mip.MEIP and the WFI wake-up
  output logic [IRQ_PRIO_W:0]   irq_cur_level_o,   // 0 thread mode, {1, L} level L
  output logic                  irq_ack_o,
  output logic [IRQ_ID_W-1:0]   irq_ack_id_o,
  output logic                  irq_done_o,
  output logic [IRQ_ID_W-1:0]   irq_done_id_o,
  output logic                  irq_done_repend_o, // the done withdraws a re-vectored entry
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
  input  logic [31:0]          dbg_reg_instr_i,
  input  logic [31:0]          dbg_bp_addr_i [Cfg.dbg_breakpoints],
  input  logic [Cfg.dbg_breakpoints-1:0] dbg_bp_en_i,
  input  logic [31:0]          dbg_wp_addr_i [Cfg.dbg_watchpoints],
  input  logic [31:0]          dbg_wp_mask_i [Cfg.dbg_watchpoints],
  input  logic [Cfg.dbg_watchpoints-1:0] dbg_wp_en_i,
  input  logic [1:0]           dbg_wp_kind_i [Cfg.dbg_watchpoints],
  input  logic                 dbg_ebreak_halt_i,
  input  logic                 dbg_halt_on_reset_i,
  input  logic [31:0]          dbg_boot_addr_i,   // the halted pc before any fetch
  output logic                 dbg_fetch_en_o,    // a debugger resume has started fetch
  // status
  output logic            sleeping_o,   // WFI
  // retirement
  output od_rvfi_t        rvfi_o [NUM_SLOTS]
);

  // ------------------------------------------------------------------------------------------
  // Signals between the stages
  // ------------------------------------------------------------------------------------------
  // pipeline control
  logic                 flush_w;        // flush from W: E2, E1, D and the front end
  logic [31:0]          flush_w_pc;
  logic                 w_fence_i;
  logic                 w_replay;
  logic                 e1_stall;       // E1 keeps its instructions (from flops)
  logic                 e1_first;       // E1 holds its instructions' first cycle
  logic                 e1_redirect;    // E1 redirect (late in the cycle)
  logic [NUM_SLOTS-1:0] e1_kill;        // younger E1 instruction squashed by an older one
  logic                 d_squash;       // D issues nothing (the cycle after a redirect)
  logic                 d_refetch;      // D refetches a cut instruction (late in the cycle)
  logic [31:0]          d_refetch_pc;
  logic                 div_wait;
  logic                 fdiv_wait;
  logic                 fs_off;         // mstatus.FS = Off
  logic                 lsu_refused;
  logic                 sleeping_wait;  // a WFI waits at W
  logic                 w_hold;         // W keeps its instructions
  logic                 e2_issue_ok;    // an external load may leave from E2 (flops)
  logic                 w_issue_ok;     // ... from W
  logic                 ext_e2_wait;
  logic                 ext_w_wait;
  logic                 ext_entry_wait; // ... and an interrupt entry waits for it
  // read only by the testbench's probe (entries wait for it, outside the entry bound)
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 serial_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 wq_empty;
  logic                 wr_pending;     // a store outside the DTCMs is queued or awaits B
  logic [Cfg.dbg_watchpoints-1:0] w_wp_pend;
  logic                 irq_req;        // a boundary of W takes an interrupt entry (flops)
  logic                 dbg_halt_pend;
  logic [NUM_SLOTS-1:0] mispredict;
  logic [NUM_SLOTS-1:0] refetch;
  logic [31:0]          next_pc [NUM_SLOTS];
  logic [HPM_NUM_EVENTS-1:0] hpm_event;  // events of this cycle, for the event counters
  logic                 ev_empty;
  logic                 ev_load_use;
  logic                 ev_mul_use;
  logic                 ev_other_dep;
  logic                 ev_sb_full;
  logic                 ev_pair_refused;
  // E1
  logic [NUM_SLOTS-1:0] e1_valid;
  logic                 e1_p1_older;
  od_e1_t               e1 [NUM_SLOTS];
  logic [31:0]          e1_rs1 [NUM_SLOTS];   // forwarded operands
  logic [31:0]          e1_rs2 [NUM_SLOTS];
  logic [31:0]          e1_rs3 [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e1_ok;
  logic                 e1_p0_en;
  od_mem_e1_t           mem_e1;
  logic                 mem_e1_valid;
  // E2
  logic [NUM_SLOTS-1:0] e2_valid;
  logic                 e2_p1_older;
  od_ex_t               e2 [NUM_SLOTS];
  od_mem_e2_t           mem_e2;
  logic [31:0]          mul_result;
  // W
  logic [NUM_SLOTS-1:0] w_valid;
  logic                 w_p1_older;
  od_ex_t               w [NUM_SLOTS];
  od_ex_t               w_reg [NUM_SLOTS];  // the W registers, without the W view's access data
  logic [31:0]          w_result_fwd [NUM_SLOTS];
  od_flag_wr_t          w_fwr [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] retire;
  logic                 w_commit;
  logic [31:0]          fpu_result;
  logic [4:0]           fpu_fflags;
  logic [31:0]          mac_gpr;
  logic                 mac_z;
  logic                 mac_n;
  logic                 mac_v;
  // register-file writes of W
  logic                 rf_we    [W_RF_PORTS];
  logic [4:0]           rf_waddr [W_RF_PORTS];
  logic [31:0]          rf_wdata [W_RF_PORTS];
  logic                 frf_we    [NUM_SLOTS];
  logic [4:0]           frf_waddr [NUM_SLOTS];
  logic [31:0]          frf_wdata [NUM_SLOTS];
  // store buffer
  logic                 sb_empty;
  logic                 sb_full;
  logic                 sb_almost_full;
  // CSRs, privilege, branch file, interrupt save and restore
  logic [2:0]           frm;
  od_priv_e             priv;
  logic [31:0]          dsp_wdata;
  logic                 dspstat_we;
  logic                 dspflags_we;
  logic [31:0]          dspstat;
  logic [31:0]          dspflags;
  logic                 dspxv_we;
  logic [31:0]          dspxv;
  od_bf_save_t          flags_saved;
  logic [ACC_W-1:0]     acc [NUM_ACC];
  logic                 dsp_restore;
  od_sh_dsp_t           dsp_restore_data;
  // hardware loops
  logic                 lp_setup_e1;
  logic                 lp_setup_bad;
  logic [NUM_SLOTS-1:0] lp_back;
  logic [31:0]          lp_target [NUM_SLOTS];
  logic [NUM_HWLOOPS-1:0] lp_dec [NUM_SLOTS];
  logic [NUM_HWLOOPS-1:0] lp_w_dec [NUM_SLOTS];
  logic [31:0]          lp_e1_pc [NUM_SLOTS];
  logic [31:0]          lp_w_pc [NUM_SLOTS];
  logic                 lp_w_setup;
  logic                 lp_w_lock;
  logic                 lp_w_unlock;
  logic                 lp_w_back;
  logic [31:0]          lp_w_target;
  logic                 lp_csr_hit;
  logic [31:0]          lp_csr_rdata;
  logic                 lp_csr_we;
  logic                 lp_clear;
  od_hwloop_pkg::od_lp_set_t lp_arch;
  // PMP
  logic                 pmp_ld_fault;
  logic                 pmp_st_fault;
  logic                 e2_pmp_fault;
  logic                 pmp_ld2_fault;
  logic                 e2_pmp_fault_x;
  logic                 e2_pmp_fault_y;
  logic [31:0]          e2_pmp_tval;
  logic [3:0]           mem_e2_rmask_hi;
  logic [31:0]          mem_e2_word_hi;
  logic [29:0]          mem_e2_waddr_hi;
  logic                 mem_e2_dual;
  logic [31:0]          mem_e2_addr_y;
  logic [29:0]          mem_e2_waddr_y_hi;
  logic [31:0]          mem_addr_y;
  od_priv_e             ls_priv;

  // AxPROT[0] of the bus interface unit: fetch the current mode (loads and stores take the
  // load and store privilege under MPRV, od_ext_access).
  assign fetch_priv_m_o = (priv == PRIV_M);
  logic                 pmp_csr_hit;
  logic [31:0]          pmp_csr_rdata;
  logic                 pmp_csr_we;
  // debug
  logic                 dbg_block;
  logic                 dbg_single;
  logic                 dbg_irq_mask;
  logic                 dbg_idle;
  logic                 dbg_redirect;
  logic [31:0]          dbg_redirect_pc;
  logic [4:0]           dbg_gpr_raddr;
  logic [31:0]          dbg_gpr_rdata;
  logic                 dbg_gpr_we;
  logic [4:0]           dbg_gpr_waddr;
  logic [31:0]          dbg_gpr_wdata;
  logic                 dbg_inj_valid;
  od_fetch_instr_t      dbg_inj_instr;
  logic                 dbg_inj_rs1_en;
  logic [31:0]          dbg_inj_rs1;
  logic                 dbg_exec;       // an injected instruction is in the pipeline
  logic                 dbg_exc;        // ... raises an exception at W (it takes no trap)
  od_exc_cause_e        dbg_exc_cause;
  logic                 dbg_count_stop; // the core was halted in the cycle of hpm_event
  logic [HPM_NUM_EVENTS-1:0] hpm_event_run;
  od_bp_update_t        e1_bp_update;
  logic                 dbg_rf_mask;
  logic                 dbg_watch_en;
  logic [Cfg.dbg_watchpoints-1:0] dbg_e2_wp_hit;
  logic [Cfg.dbg_watchpoints-1:0] dbg_wp_hit;
  logic [1:0]           d_issue_count;  // D's issue count (to the align unit unless injected)
  logic                 d_rf_we [W_RF_PORTS];

  // The align unit does not advance for an injected instruction; its W integer writes go to
  // the debugger instead of the register file and write no flag of the branch file.
  assign issue_count_o = dbg_exec ? 2'd0 : d_issue_count;
  // An injected instruction trains no predictor, and no event of a halted cycle is counted.
  always_comb begin
    bp_update_o = e1_bp_update;
    bp_update_o.valid = e1_bp_update.valid && !dbg_exec;
  end
  assign hpm_event_run = dbg_count_stop ? '0 : hpm_event;
  for (genvar k = 0; k < W_RF_PORTS; k++) begin : gen_dbg_rf
    assign d_rf_we[k] = rf_we[k] && !(dbg_rf_mask && (k < NUM_SLOTS));
  end

  // ------------------------------------------------------------------------------------------
  // D
  // ------------------------------------------------------------------------------------------
  od_stage_d u_stage_d (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    // front end
    .instr_i           (instr_i),
    .issue_count_o     (d_issue_count),
    // debug run control
    .dbg_block_i       (dbg_block),
    .dbg_single_i      (dbg_single),
    .dbg_inj_valid_i   (dbg_inj_valid),
    .dbg_inj_instr_i   (dbg_inj_instr),
    .dbg_inj_rs1_en_i  (dbg_inj_rs1_en),
    .dbg_inj_rs1_i     (dbg_inj_rs1),
    // pipeline control
    .e1_stall_i        (e1_stall),
    .d_squash_i        (d_squash),
    .e1_redirect_i     (e1_redirect),
    .e1_kill_i         (e1_kill),
    .flush_i           (flush_w),
    .d_refetch_o       (d_refetch),
    .d_refetch_pc_o    (d_refetch_pc),
    // E1 registers, forwarded operands
    .e1_valid_o        (e1_valid),
    .e1_p1_older_o     (e1_p1_older),
    .e1_o              (e1),
    .e1_rs1_fwd_i      (e1_rs1),
    .e1_rs2_fwd_i      (e1_rs2),
    .e1_rs3_fwd_i      (e1_rs3),
    // scoreboard writers in E2 and W
    .e2_valid_i        (e2_valid),
    .e2_i              (e2),
    .w0_valid_i        (w_valid[0]),
    .w0_i              (w[0]),
    .frm_i             (frm),
    .fs_off_i          (fs_off),
    // store buffer
    .sb_empty_i        (sb_empty),
    .sb_full_i         (sb_full),
    .sb_almost_full_i  (sb_almost_full),
    // register-file writes of W
    .rf_we_i           (d_rf_we),
    .rf_waddr_i        (rf_waddr),
    .rf_wdata_i        (rf_wdata),
    .frf_we_i          (frf_we),
    .frf_waddr_i       (frf_waddr),
    .frf_wdata_i       (frf_wdata),
    // debugger's GPR port
    .dbg_gpr_raddr_i   (dbg_gpr_raddr),
    .dbg_gpr_rdata_o   (dbg_gpr_rdata),
    .dbg_gpr_we_i      (dbg_gpr_we),
    .dbg_gpr_waddr_i   (dbg_gpr_waddr),
    .dbg_gpr_wdata_i   (dbg_gpr_wdata),
    // event-counter reasons
    .ev_empty_o        (ev_empty),
    .ev_load_use_o     (ev_load_use),
    .ev_mul_use_o      (ev_mul_use),
    .ev_other_dep_o    (ev_other_dep),
    .ev_sb_full_o      (ev_sb_full),
    .ev_pair_refused_o (ev_pair_refused)
  );

  // ------------------------------------------------------------------------------------------
  // E1 and the E2 registers
  // ------------------------------------------------------------------------------------------
  od_stage_e1 u_stage_e1 (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    // E1 registers
    .e1_valid_i         (e1_valid),
    .e1_p1_older_i      (e1_p1_older),
    .e1_i               (e1),
    // pipeline control
    .e1_stall_i         (e1_stall),
    .e1_first_i         (e1_first),
    .e1_kill_i          (e1_kill),
    .flush_i            (flush_w),
    .div_wait_o         (div_wait),
    .fdiv_wait_o        (fdiv_wait),
    // resolution, predictor update
    .mispredict_o       (mispredict),
    .refetch_o          (refetch),
    .next_pc_o          (next_pc),
    .bp_update_o        (e1_bp_update),
    // forwarded operands, execute enables
    .e1_rs1_o           (e1_rs1),
    .e1_rs2_o           (e1_rs2),
    .e1_rs3_o           (e1_rs3),
    .e1_ok_o            (e1_ok),
    .e1_p0_en_o         (e1_p0_en),
    // memory pipe
    .mem_i              (mem_e1),
    .mem_valid_i        (mem_e1_valid),
    // hardware loops
    .lp_setup_o         (lp_setup_e1),
    .lp_setup_bad_i     (lp_setup_bad),
    .lp_back_i          (lp_back),
    .lp_target_i        (lp_target),
    .lp_dec_i           (lp_dec),
    // E2 registers
    .e2_valid_o         (e2_valid),
    .e2_p1_older_o      (e2_p1_older),
    .e2_o               (e2),
    // W
    .w_valid_i          (w_valid),
    .w_i                (w_reg),
    .w_result_fwd_i     (w_result_fwd),
    .w_fwr_i            (w_fwr),
    .w_p1_older_i       (w_p1_older),
    .w_retire_i         (retire),
    .rf_we_i            (d_rf_we),
    .rf_waddr_i         (rf_waddr),
    .rf_wdata_i         (rf_wdata),
    .dbg_gpr_we_i       (dbg_gpr_we),
    .dbg_gpr_waddr_i    (dbg_gpr_waddr),
    .dbg_gpr_wdata_i    (dbg_gpr_wdata),
    // branch-file CSRs, interrupt save and restore
    .dspflags_we_i      (dspflags_we),
    .dspxv_we_i         (dspxv_we),
    .dspstat_we_i       (dspstat_we),
    .dsp_wdata_i        (dsp_wdata),
    .dspflags_o         (dspflags),
    .dspxv_o            (dspxv),
    .dspstat_o          (dspstat),
    .flags_saved_o      (flags_saved),
    .acc_o              (acc),
    .dsp_restore_i      (dsp_restore),
    .flags_restore_i    (dsp_restore_data.flags),
    .acc_restore_i      (dsp_restore_data.acc),
    // results delivered in E2 and W
    .frm_i              (frm),
    .mul_result_o       (mul_result),
    .fpu_result_o       (fpu_result),
    .fpu_fflags_o       (fpu_fflags),
    .mac_gpr_o          (mac_gpr),
    .mac_z_o            (mac_z),
    .mac_n_o            (mac_n),
    .mac_v_o            (mac_v)
  );

  // ------------------------------------------------------------------------------------------
  // Memory pipe (pipe 0)
  // ------------------------------------------------------------------------------------------
  od_mem_pipe #(
    .Cfg       (Cfg),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_mem_pipe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    // E1 instruction of pipe 0
    .e1_dec_i         (e1[0].dec),
    .e1_ok_i          (e1_ok[0]),
    .e1_en_i          (e1_p0_en),
    .e1_rs1_i         (e1_rs1[0]),
    .e1_rs2_i         (e1_rs2[0]),
    // pipeline control
    .e1_stall_i       (e1_stall),
    .e1_kill_i        (e1_kill[0]),
    .flush_i          (flush_w),
    .refused_o        (lsu_refused),
    // E1 and E2 results
    .e1_valid_o       (mem_e1_valid),
    .e1_o             (mem_e1),
    .e2_o             (mem_e2),
    .e2_rmask_hi_o    (mem_e2_rmask_hi),
    .e2_word_hi_o     (mem_e2_word_hi),
    // addresses for the PMP checks of E2 and the watchpoints
    .e1_addr_y_o      (mem_addr_y),
    .e2_waddr_hi_o    (mem_e2_waddr_hi),
    .e2_dual_o        (mem_e2_dual),
    .e2_addr_y_o      (mem_e2_addr_y),
    .e2_waddr_y_hi_o  (mem_e2_waddr_y_hi),
    // W
    .w_retire_i       (retire[0]),
    .w_hold_i         (w_hold),
    .w_commit_i       (w_commit),
    // store buffer
    .biu_wr_pending_i (wr_pending),
    .sb_empty_o       (sb_empty),
    .sb_full_o        (sb_full),
    .sb_almost_full_o (sb_almost_full),
    // data TCMs
    .xdtcm_req_o      (xdtcm_req_o),
    .xdtcm_rsp_i      (xdtcm_rsp_i),
    .xdtcm_next_req_o (xdtcm_next_req_o),
    .xdtcm_next_rsp_i (xdtcm_next_rsp_i),
    .xdtcm_claim_o    (xdtcm_claim_o),
    .xdtcm_refuse_i   (xdtcm_refuse_i),
    .ydtcm_req_o      (ydtcm_req_o),
    .ydtcm_rsp_i      (ydtcm_rsp_i),
    .ydtcm_next_req_o (ydtcm_next_req_o),
    .ydtcm_next_rsp_i (ydtcm_next_rsp_i),
    .ydtcm_claim_o    (ydtcm_claim_o),
    .ydtcm_refuse_i   (ydtcm_refuse_i)
  );

  // ------------------------------------------------------------------------------------------
  // E2 -> W and W
  // ------------------------------------------------------------------------------------------
  od_stage_w #(
    .Cfg       (Cfg),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_stage_w (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    // E2 registers and E2 results
    .e2_valid_i         (e2_valid),
    .e2_p1_older_i      (e2_p1_older),
    .e2_i               (e2),
    .mem_e2_i           (mem_e2),
    .e2_pmp_fault_i     (e2_pmp_fault),
    .e2_pmp_tval_i      (e2_pmp_tval),
    .mem_e2_rmask_hi_i  (mem_e2_rmask_hi),
    .mem_e2_word_hi_i   (mem_e2_word_hi),
    .mul_result_i       (mul_result),
    // W results of the MAC unit and the FPU
    .mac_gpr_i          (mac_gpr),
    .mac_z_i            (mac_z),
    .mac_n_i            (mac_n),
    .mac_v_i            (mac_v),
    .fpu_result_i       (fpu_result),
    .fpu_fflags_i       (fpu_fflags),
    // W as retired
    .w_valid_o          (w_valid),
    .w_p1_older_o       (w_p1_older),
    .w_o                (w),
    .w_reg_o            (w_reg),
    .w_result_fwd_o     (w_result_fwd),
    .w_fwr_o            (w_fwr),
    .retire_o           (retire),
    .w_commit_o         (w_commit),
    // flush from W
    .flush_o            (flush_w),
    .flush_pc_o         (flush_w_pc),
    .fence_i_o          (w_fence_i),
    .replay_o           (w_replay),
    .sleeping_wait_o    (sleeping_wait),
    .w_hold_o           (w_hold),
    .e2_issue_ok_i      (e2_issue_ok),
    .w_issue_ok_i       (w_issue_ok),
    .ext_e2_wait_o      (ext_e2_wait),
    .ext_w_wait_o       (ext_w_wait),
    .ext_entry_wait_o   (ext_entry_wait),
    .wq_empty_o         (wq_empty),
    .w_wp_pend_o        (w_wp_pend),
    .irq_req_o          (irq_req),
    .dbg_halt_pend_i    (dbg_halt_pend),
    // register-file writes
    .rf_we_o            (rf_we),
    .rf_waddr_o         (rf_waddr),
    .rf_wdata_o         (rf_wdata),
    .frf_we_o           (frf_we),
    .frf_waddr_o        (frf_waddr),
    .frf_wdata_o        (frf_wdata),
    // external accesses
    .periph_req_o       (periph_req_o),
    .periph_rsp_i       (periph_rsp_i),
    .itcm_req_o         (itcm_req_o),
    .itcm_rsp_i         (itcm_rsp_i),
    .biu_req_o          (biu_req_o),
    .biu_rsp_i          (biu_rsp_i),
    .biu_abandon_o      (biu_abandon_o),
    .busto_o            (busto_o),
    // hardware-loop unit
    .lp_csr_hit_i       (lp_csr_hit),
    .lp_csr_rdata_i     (lp_csr_rdata),
    .lp_csr_we_o        (lp_csr_we),
    .lp_setup_o         (lp_w_setup),
    .lp_lock_o          (lp_w_lock),
    .lp_unlock_o        (lp_w_unlock),
    .lp_back_i          (lp_w_back),
    .lp_target_i        (lp_w_target),
    .lp_clear_o         (lp_clear),
    // PMP CSRs
    .pmp_csr_hit_i      (pmp_csr_hit),
    .pmp_csr_rdata_i    (pmp_csr_rdata),
    .pmp_csr_we_o       (pmp_csr_we),
    // CSRs
    .dspstat_i          (dspstat),
    .dspflags_i         (dspflags),
    .dspxv_i            (dspxv),
    .dspstat_we_o       (dspstat_we),
    .dspflags_we_o      (dspflags_we),
    .dspxv_we_o         (dspxv_we),
    .dsp_wdata_o        (dsp_wdata),
    .frm_o              (frm),
    .priv_o             (priv),
    .ls_priv_o          (ls_priv),
    .sleeping_o         (sleeping_o),
    .fs_off_o           (fs_off),
    // shadow-stack save and restore
    .lp_arch_i          (lp_arch),
    .lbctl_i            (lb_lock_on_fill_o),
    .flags_saved_i      (flags_saved),
    .acc_i              (acc),
    .dsp_restore_o      (dsp_restore),
    .dsp_restore_data_o (dsp_restore_data),
    // interrupt controller
    .irq_mask_i         (dbg_irq_mask),
    .irq_valid_i        (irq_valid_i),
    .irq_id_i           (irq_id_i),
    .irq_level_i        (irq_level_i),
    .irq_handler_i      (irq_handler_i),
    .irq_handler_en_i   (irq_handler_en_i),
    .irq_pending_i      (irq_pending_i),
    .irq_cur_level_o    (irq_cur_level_o),
    .irq_ack_o          (irq_ack_o),
    .irq_ack_id_o       (irq_ack_id_o),
    .irq_done_o         (irq_done_o),
    .irq_done_id_o      (irq_done_id_o),
    .irq_done_repend_o  (irq_done_repend_o),
    // event counters
    .hpm_event_i        (hpm_event_run),
    // debug
    .e2_wp_hit_i        (dbg_e2_wp_hit),
    .wp_hit_o           (dbg_wp_hit),
    .dbg_exec_i         (dbg_exec),
    .dbg_exc_o          (dbg_exc),
    .dbg_exc_cause_o    (dbg_exc_cause),
    .dbg_resume_i       (dbg_redirect),
    .dbg_resume_pc_i    (dbg_redirect_pc),
    // retirement
    .rvfi_o             (rvfi_o)
  );

  // An AXI or ITCM store in E2 or W that has not yet entered the write queue (from flops).
  logic ext_store_pend;

  assign ext_store_pend = (e2_valid[0] && e2[0].serial && !e2[0].exc && !e2[0].periph &&
                           (e2[0].mem_wmask != 4'h0)) ||
                          (w_valid[0] && w_reg[0].serial && !w_reg[0].exc && !w_reg[0].periph &&
                           (w_reg[0].mem_wmask != 4'h0));
  // A store outside the DTCMs is pending while it is in E2 or W, queued or awaits its B
  // response (FENCE, FENCE.I, the store buffer's empty status and the debugger's idle wait for
  // it). irq_req (od_trap, from flops): an interrupt request that a boundary of W takes; it
  // keeps an external load's request from leaving in E2 and at W.
  assign wr_pending = biu_wr_pending_i || !wq_empty || ext_store_pend;
  assign serial_active = ext_entry_wait || sleeping_wait;

  // ------------------------------------------------------------------------------------------
  // Stall, kill, flush and redirect: W has priority over E1 (it is older)
  // ------------------------------------------------------------------------------------------
  od_pipe_ctrl u_pipe_ctrl (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    // stall conditions (from flops)
    .div_wait_i       (div_wait),
    .fdiv_wait_i      (fdiv_wait),
    .refused_i        (lsu_refused),
    .ext_e2_wait_i    (ext_e2_wait),
    .ext_w_wait_i     (ext_w_wait),
    .sleeping_i       (sleeping_wait),
    .e2_valid_i       (e2_valid),
    .e2_p1_older_i    (e2_p1_older),
    .e2_i             (e2),
    .w_valid_i        (w_valid),
    .w_i              (w_reg),
    .w_wp_pend_i      (w_wp_pend != '0),
    .irq_req_i        (irq_req),
    .dbg_halt_pend_i  (dbg_halt_pend),
    .e2_issue_ok_o    (e2_issue_ok),
    .w_issue_ok_o     (w_issue_ok),
    // E1 resolution
    .e1_mispredict_i  (mispredict),
    .e1_refetch_i     (refetch),
    .e1_next_pc_i     (next_pc),
    .e1_p1_older_i    (e1_p1_older),
    // W flush and retirement
    .w_flush_i        (flush_w),
    .w_flush_pc_i     (flush_w_pc),
    .w_fence_i_i      (w_fence_i),
    .w_replay_i       (w_replay),
    .w_retire_i       (retire),
    // debug
    .dbg_redirect_i   (dbg_redirect),
    .dbg_redirect_pc_i(dbg_redirect_pc),
    // refetch of a cut instruction from D
    .d_refetch_i      (d_refetch),
    .d_refetch_pc_i   (d_refetch_pc),
    // event-counter reasons of D
    .d_empty_i        (ev_empty),
    .d_load_use_i     (ev_load_use),
    .d_mul_use_i      (ev_mul_use),
    .d_other_dep_i    (ev_other_dep),
    .d_sb_full_i      (ev_sb_full),
    .d_pair_refused_i (ev_pair_refused),
    // control
    .e1_stall_o       (e1_stall),
    .e1_first_o       (e1_first),
    .e1_redirect_o    (e1_redirect),
    .e1_kill_o        (e1_kill),
    .d_squash_o       (d_squash),
    .redirect_o       (redirect_o),
    .hpm_event_o      (hpm_event)
  );

  // ------------------------------------------------------------------------------------------
  // Hardware loops: back edges checked in E1, loop state committed at W
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_lp_pc
    assign lp_e1_pc[p] = e1[p].dec.pc;
    assign lp_w_pc[p] = w[p].pc;
    assign lp_w_dec[p] = w[p].lp_dec;
  end

  od_hwloop #(
    .LockCntW(LbCntW)
  ) u_hwloop (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    // E1
    .e1_older_i         (e1_p1_older),
    .e1_valid_i         (dbg_exec ? '0 : e1_ok),
    .e1_pc_i            (lp_e1_pc),
    .e1_setup_i         (lp_setup_e1),
    .e1_setup_idx_i     (e1[0].dec.hwloop_idx),
    .e1_setup_offset_i  (e1[0].dec.imm),
    .e1_setup_count_i   (e1_rs1[0]),
    .e1_setup_bad_o     (lp_setup_bad),
    .e1_back_o          (lp_back),
    .e1_target_o        (lp_target),
    .e1_dec_o           (lp_dec),
    .e1_adv_i           (!e1_stall),
    .e1_kill_i          (e1_kill),
    // W
    .w_older_i          (w_p1_older),
    .w_retire_i         (retire),
    .w_inject_i         (dbg_exec),
    .w_pc_i             (lp_w_pc),
    .w_dec_i            (lp_w_dec),
    .w_setup_i          (lp_w_setup),
    .w_setup_idx_i      (w[0].insn[7]),
    .w_setup_offset_i   ({23'h0, w[0].insn[27:20], 1'b0}),
    .w_setup_count_i    (w[0].rs1_rdata),
    .w_lb_lock_i        (lp_w_lock),
    .w_lb_unlock_i      (lp_w_unlock),
    // CSRs
    .csr_addr_i         (w[0].csr_addr),
    .csr_hit_o          (lp_csr_hit),
    .csr_rdata_o        (lp_csr_rdata),
    .csr_we_i           (lp_csr_we),
    .csr_wdata_i        (dsp_wdata),
    .w_back_o           (lp_w_back),
    .w_target_o         (lp_w_target),
    .flush_i            (flush_w),
    // interrupt save and restore
    .arch_o             (lp_arch),
    .irq_clear_i        (lp_clear),
    .irq_restore_i      (dsp_restore),
    .irq_restore_data_i (dsp_restore_data.lp),
    .irq_restore_lbctl_i (dsp_restore_data.lbctl),
    // front end and loop buffer
    .restore_o          (lp_restore_o),
    .lb_lock_on_fill_o  (lb_lock_on_fill_o),
    .lb_unlock_all_o    (lb_unlock_all_o),
    .lb_nofill_o        (lb_nofill_o),
    .lb_locked_i        (lb_locked_i)
  );

  // ------------------------------------------------------------------------------------------
  // PMP: CSRs at W, load and store checks in E2, fetch-line check in F2
  // ------------------------------------------------------------------------------------------
  od_pmp #(
    .Cfg(Cfg)
  ) u_pmp (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    // CSRs
    .csr_addr_i  (w[0].csr_addr),
    .csr_we_i    (pmp_csr_we),
    .csr_wdata_i (dsp_wdata),
    .csr_rdata_o (pmp_csr_rdata),
    .csr_hit_o   (pmp_csr_hit),
    .priv_i      (priv),
    .ls_priv_i   (ls_priv),
    // Y half of a dual load in E2: its registered address and the word after its word
    .ld2_addr_i     (mem_e2_addr_y),
    .ld2_hi_valid_i (1'b1),
    .ld2_hi_waddr_i (mem_e2_waddr_y_hi),
    .ld2_fault_o    (pmp_ld2_fault),
    // fetch line
    .if_addr_i   (pmp_if_addr_i),
    .if_fault_o  (pmp_if_fault_o),
    // load and store of E2: the registered address, so the PMP compares do not follow the
    // E1 address adder in the same cycle
    .ld_addr_i   (e2[0].mem_addr),
    .ld_size_i   (e2[0].mem_size),
    .ld_hi_valid_i (1'b1),
    .ld_hi_waddr_i (mem_e2_waddr_hi),
    .ld_fault_o  (pmp_ld_fault),
    .st_addr_i   (e2[0].mem_addr),
    .st_size_i   (e2[0].mem_size),
    .st_fault_o  (pmp_st_fault)
  );

  // A DTCM load or store or an access at W in E2 without an earlier exception; stores are
  // those with write bytes.
  // The Y half of a dual load is checked before the X half (the fault order of PLXY), both on
  // registered E2 addresses, every granule they touch.
  assign e2_pmp_fault_x = e2_valid[0] && !e2[0].exc &&
                          (e2[0].load || e2[0].store || e2[0].serial) &&
                          ((e2[0].mem_wmask != 4'h0) ? pmp_st_fault : pmp_ld_fault);
  assign e2_pmp_fault_y = e2_valid[0] && !e2[0].exc && e2[0].load && mem_e2_dual &&
                          pmp_ld2_fault;
  assign e2_pmp_fault = e2_pmp_fault_x || e2_pmp_fault_y;
  assign e2_pmp_tval = e2_pmp_fault_y ? mem_e2_addr_y : e2[0].mem_addr;

  // ------------------------------------------------------------------------------------------
  // Debug run control: halt at an instruction boundary, resume, step, breakpoints, EBREAK,
  // watchpoints, GPR access and instruction injection
  // ------------------------------------------------------------------------------------------
  logic rf_we_w [NUM_SLOTS];
  logic [31:0] rf_wdata_w [NUM_SLOTS];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_dbg_w
    assign rf_we_w[i] = rf_we[i];
    assign rf_wdata_w[i] = rf_wdata[i];
  end

  logic dbg_idle_regs;

  assign dbg_idle_regs = (e1_valid == '0) && (e2_valid == '0) && (w_valid == '0) && sb_empty &&
                         !wr_pending;
  assign dbg_idle = dbg_idle_regs && !flush_w && !e1_redirect;

  od_debug_watch #(
    .NumWp(Cfg.dbg_watchpoints)
  ) u_dbg_watch (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .e1_adv_i    (!e1_stall),
    .e1_dual_i   (e1[0].dec.mem_dual),
    .e1_addr_y_i (mem_addr_y),
    .e2_valid_i  (e2_valid[0]),
    .e2_addr_i   (e2[0].mem_addr),
    .e2_rmask_i  (e2[0].mem_rmask),
    .e2_wmask_i  (e2[0].mem_wmask),
    .watch_en_i  (dbg_watch_en),
    .wp_addr_i   (dbg_wp_addr_i),
    .wp_mask_i   (dbg_wp_mask_i),
    .wp_en_i     (dbg_wp_en_i),
    .wp_kind_i   (dbg_wp_kind_i),
    .e2_hit_o    (dbg_e2_wp_hit)
  );

  od_dbg_ctrl #(
    .NumBp(Cfg.dbg_breakpoints),
    .NumWp(Cfg.dbg_watchpoints)
  ) u_dbg_ctrl (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    // run control
    .halt_req_i      (dbg_halt_req_i),
    .resume_req_i    (dbg_resume_req_i),
    .step_req_i      (dbg_step_req_i),
    .halt_on_reset_i (dbg_halt_on_reset_i),
    .ebreak_halt_i   (dbg_ebreak_halt_i),
    .halted_o        (dbg_halted_o),
    .halt_pend_o     (dbg_halt_pend),
    .halted_pc_o     (dbg_halted_pc_o),
    .halt_cause_o    (dbg_halt_cause_o),
    .halt_index_o    (dbg_halt_index_o),
    .bp_addr_i       (dbg_bp_addr_i),
    .bp_en_i         (dbg_bp_en_i),
    .fetch_en_o      (dbg_fetch_en_o),
    .boot_addr_i     (dbg_boot_addr_i),
    // D
    .d_instr_i       (instr_i),
    .issue_count_i   (d_issue_count),
    .d_squash_i      (d_squash),
    .d_block_o       (dbg_block),
    .d_single_o      (dbg_single),
    // instruction injection
    .inj_valid_o     (dbg_inj_valid),
    .inj_instr_o     (dbg_inj_instr),
    .inj_rs1_en_o    (dbg_inj_rs1_en),
    .inj_rs1_o       (dbg_inj_rs1),
    .exec_o          (dbg_exec),
    .count_stop_o    (dbg_count_stop),
    // pipeline
    .idle_i          (dbg_idle),
    .idle_regs_i     (dbg_idle_regs),
    .redirect_i      (redirect_o),
    .retire_i        (retire),
    .exc_i           (dbg_exc),
    .exc_cause_i     (dbg_exc_cause),
    .wp_hit_i        (dbg_wp_hit),
    .watch_en_o      (dbg_watch_en),
    .rf_we_i         (rf_we_w),
    .rf_wdata_i      (rf_wdata_w),
    .rf_mask_o       (dbg_rf_mask),
    .irq_mask_o      (dbg_irq_mask),
    .redirect_o      (dbg_redirect),
    .redirect_pc_o   (dbg_redirect_pc),
    // register access
    .reg_req_i       (dbg_reg_req_i),
    .reg_we_i        (dbg_reg_we_i),
    .reg_space_i     (dbg_reg_space_i),
    .reg_addr_i      (dbg_reg_addr_i),
    .reg_instr_i     (dbg_reg_instr_i),
    .reg_wdata_i     (dbg_reg_wdata_i),
    .reg_rdata_o     (dbg_reg_rdata_o),
    .reg_ack_o       (dbg_reg_ack_o),
    .reg_err_o       (dbg_reg_err_o),
    .gpr_raddr_o     (dbg_gpr_raddr),
    .gpr_rdata_i     (dbg_gpr_rdata),
    .gpr_we_o        (dbg_gpr_we),
    .gpr_waddr_o     (dbg_gpr_waddr),
    .gpr_wdata_o     (dbg_gpr_wdata)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A W instruction never writes a PMP CSR and a loop CSR at once (disjoint addresses).
  a_csr_we_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pmp_csr_we && lp_csr_we)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
