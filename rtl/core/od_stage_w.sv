// od_stage_w: the E2-to-W step and the W stage of the back end.
//
// E2 -> W: load data, its flags and its precise fault (pipe 0), the MUL result (pipe 1). W: the W
// registers, loads and stores outside the DTCMs (od_ext_access: a load's response is loaded into
// its W register), the results and flags of the MAC unit and the FPU, od_commit (precise
// exceptions, retirement, CSRs, interrupt entry and return), the loop-unit commits at W, the flush
// from W, the register-file write ports and the retirement port (od_retire). Debug: the watchpoint
// hits of pipe 0 step from E2 into W with the W registers; a retiring hit refetches after the W
// pair (as a loop CSR write does) and is reported on wp_hit_o; an instruction the debugger injected
// is not reported on rvfi_o.
//
// Latency: W holds (from flops) while an external load waits for its response or a store for
// room in the write queue, and while a WFI waits; E2 is empty then. The younger pipe-1
// instruction waits with the access (a MAC-unit or FPU one is refetched after it). Results
// written at W reach D through the register files' write-through. Handshakes: the ports of
// the external accesses (req/gnt, rvalid) in od_ext_access.
module od_stage_w
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // E2 registers (od_stage_e1) and the E2 results of the units
  input  logic [NUM_SLOTS-1:0] e2_valid_i,
  input  logic                 e2_p1_older_i,
  input  od_ex_t               e2_i [NUM_SLOTS],
  input  od_mem_e2_t           mem_e2_i,
  input  logic                 e2_pmp_fault_i,   // PMP denies the pipe-0 access in E2
  input  logic [31:0]          e2_pmp_tval_i,    // ... the faulting address (X or Y half)
  input  logic [3:0]           mem_e2_rmask_hi_i, // bytes of the next word a load reads
  input  logic [31:0]          mem_e2_word_hi_i, // ... and that word
  input  logic [31:0]          mul_result_i,
  // W results of the MAC unit and the FPU (pipe 1)
  input  logic [31:0]          mac_gpr_i,
  input  logic                 mac_z_i,
  input  logic                 mac_n_i,
  input  logic                 mac_v_i,
  input  logic [31:0]          fpu_result_i,
  input  logic [4:0]           fpu_fflags_i,
  // W as retired, to forwarding, the scoreboard and the units
  output logic [NUM_SLOTS-1:0] w_valid_o,
  output logic                 w_p1_older_o,
  output od_ex_t               w_o [NUM_SLOTS],
  output od_ex_t               w_reg_o [NUM_SLOTS],  // the W registers (E1 forwarding)
  output logic [31:0]          w_result_fwd_o [NUM_SLOTS],
  output od_flag_wr_t          w_fwr_o [NUM_SLOTS],
  output logic [NUM_SLOTS-1:0] retire_o,
  output logic                 w_commit_o,       // a DTCM store retires
  // flush from W (to od_pipe_ctrl and every stage)
  output logic                 flush_o,
  output logic [31:0]          flush_pc_o,
  output logic                 fence_i_o,
  output logic                 replay_o,
  output logic                 sleeping_wait_o,  // a WFI waits at W (registered)
  output logic                 w_hold_o,         // W keeps its instructions this cycle
  // external accesses: E2 issue condition and E1 stall terms (from flops)
  input  logic                 e2_issue_ok_i,
  input  logic                 w_issue_ok_i,
  output logic                 ext_e2_wait_o,
  output logic                 ext_w_wait_o,
  output logic                 ext_entry_wait_o, // ... and an interrupt entry waits for it
  output logic                 wq_empty_o,
  output logic [Cfg.dbg_watchpoints-1:0] w_wp_pend_o,  // watchpoint hits of the W access
  output logic                 irq_req_o,        // a boundary of W takes an entry (flops)
  input  logic                 dbg_halt_pend_i,  // a debug halt request waits (flops)
  // register-file writes
  output logic                 rf_we_o    [W_RF_PORTS],
  output logic [4:0]           rf_waddr_o [W_RF_PORTS],
  output logic [31:0]          rf_wdata_o [W_RF_PORTS],
  output logic                 frf_we_o    [NUM_SLOTS],
  output logic [4:0]           frf_waddr_o [NUM_SLOTS],
  output logic [31:0]          frf_wdata_o [NUM_SLOTS],
  // external accesses: peripheral registers, ITCM core port, bus interface unit
  output tcm_req_t             periph_req_o,
  input  tcm_rsp_t             periph_rsp_i,
  output tcm_req_t             itcm_req_o,
  input  tcm_rsp_t             itcm_rsp_i,
  output od_biu_req_t          biu_req_o,
  input  tcm_rsp_t             biu_rsp_i,
  output logic                 biu_abandon_o,
  output logic [15:0]          busto_o,          // BUSTO: data-read timeout in cycles
  // hardware-loop unit: CSRs, commits at W, back edge of the W instruction
  input  logic                 lp_csr_hit_i,
  input  logic [31:0]          lp_csr_rdata_i,
  output logic                 lp_csr_we_o,
  output logic                 lp_setup_o,
  output logic                 lp_lock_o,
  output logic                 lp_unlock_o,
  input  logic                 lp_back_i,
  input  logic [31:0]          lp_target_i,
  output logic                 lp_clear_o,       // interrupt entry: loops inactive
  // PMP CSRs
  input  logic                 pmp_csr_hit_i,
  input  logic [31:0]          pmp_csr_rdata_i,
  output logic                 pmp_csr_we_o,
  // branch-file CSRs, CSR write data, rounding mode, privilege
  input  logic [31:0]          dspstat_i,
  input  logic [31:0]          dspflags_i,
  input  logic [31:0]          dspxv_i,
  output logic                 dspstat_we_o,
  output logic                 dspflags_we_o,
  output logic                 dspxv_we_o,
  output logic [31:0]          dsp_wdata_o,
  output logic [2:0]           frm_o,
  output od_priv_e             priv_o,
  output od_priv_e             ls_priv_o,      // privilege of loads and stores (MPRV)
  output logic                 sleeping_o,     // WFI waits for an interrupt
  output logic                 fs_off_o,       // mstatus.FS = Off: F instructions illegal
  // state saved by the shadow stack on interrupt entry, and its restore
  input  od_hwloop_pkg::od_lp_set_t lp_arch_i,
  input  logic                 lbctl_i,        // LBCTL.LOCK
  input  od_bf_save_t          flags_saved_i,
  input  logic [ACC_W-1:0]     acc_i [NUM_ACC],
  output logic                 dsp_restore_o,
  output od_sh_dsp_t           dsp_restore_data_o,
  // interrupt controller (irq_mask_i: the debug unit masks interrupts)
  input  logic                 irq_mask_i,
  input  logic                 irq_valid_i,
  input  logic [IRQ_ID_W-1:0]  irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  input  logic [31:0]          irq_handler_i,
  input  logic                 irq_handler_en_i,
  input  logic                 irq_pending_i,
  output logic [IRQ_PRIO_W:0]  irq_cur_level_o,
  output logic                 irq_ack_o,
  output logic [IRQ_ID_W-1:0]  irq_ack_id_o,
  output logic                 irq_done_o,
  output logic [IRQ_ID_W-1:0]  irq_done_id_o,
  output logic                 irq_done_repend_o,
  // event counters
  input  logic [HPM_NUM_EVENTS-1:0] hpm_event_i,
  // debug: watchpoint hits of the E2 access of pipe 0, the retiring hits, injection
  input  logic [Cfg.dbg_watchpoints-1:0] e2_wp_hit_i,
  output logic [Cfg.dbg_watchpoints-1:0] wp_hit_o,
  input  logic                 dbg_exec_i,     // the W instructions are the debugger's
  output logic                 dbg_exc_o,      // ... and raise an exception (no trap)
  output od_exc_cause_e        dbg_exc_cause_o,
  input  logic                 dbg_resume_i,   // resume or step redirect to dbg_resume_pc_i
  input  logic [31:0]          dbg_resume_pc_i,
  // retirement
  output od_rvfi_t             rvfi_o [NUM_SLOTS]
);

  // ------------------------------------------------------------------------------------------
  // E2 -> W: load data, its flags and its precise fault (pipe 0), MUL result (pipe 1)
  // ------------------------------------------------------------------------------------------
  od_ex_t w_d     [NUM_SLOTS];
  od_ex_t w_reg_q [NUM_SLOTS];  // W pipeline registers
  logic [NUM_SLOTS-1:0] retire;
  logic   ext_wait;             // an external access waits at W (flops)
  logic   wfi_hold;             // a WFI waits in W
  logic   w_hold;
  logic   sleeping;
  logic   ext_abandon;          // od_commit: the W load leaves W without retiring
  logic   ext_rsp;              // the W load's response: into the W register
  logic   ext_err;
  logic [31:0] ext_rdata;
  logic [31:0] ext_word;

  assign w_hold = ext_wait || wfi_hold;
  assign w_hold_o = w_hold;

  always_comb begin
    w_d[0] = e2_i[0];
    w_d[1] = e2_i[1];
    if (e2_i[0].load) begin
      w_d[0].result = mem_e2_i.rdata;
      w_d[0].result2 = mem_e2_i.word_y;
      w_d[0].mem_rdata = mem_e2_i.word;
      w_d[0].fwr.v = 1'b0;
    end
    // A TCM error of a load, or PMP denying the registered E2 address (not the E1 adder's) of
    // a load, store or external access: a precise access fault that writes nothing and is not
    // performed.
    if ((e2_i[0].load && mem_e2_i.err) || e2_pmp_fault_i) begin
      w_d[0].exc = 1'b1;
      w_d[0].cause = (e2_i[0].mem_wmask != 4'h0) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      w_d[0].tval = e2_pmp_fault_i ? e2_pmp_tval_i : e2_i[0].mem_addr;
      w_d[0].rd_we = 1'b0;
      w_d[0].frd_we = 1'b0;
      w_d[0].rd2_we = 1'b0;
      w_d[0].fwr = '0;
      w_d[0].mem_rmask = 4'h0;
      w_d[0].mem_wmask = 4'h0;
      w_d[0].replay = 1'b0;
    end
    if (e2_i[1].unit == UNIT_MUL) begin
      w_d[1].result = mul_result_i;
    end
  end

  // The next word of a load that runs past its word, for the retirement port only (no other
  // W consumer reads it); none after a fault.
  logic [3:0]  w_rmask_hi_d;
  logic [3:0]  w_rmask_hi_q;
  logic [31:0] w_word_hi_q;

  assign w_rmask_hi_d = (e2_i[0].load && !mem_e2_i.err && !e2_pmp_fault_i) ?
                        mem_e2_rmask_hi_i : 4'h0;

  // A waiting external access or WFI keeps W: an instruction of the pair that retires leaves
  // (the older pipe-1 instruction in the first cycle), the pipe-0 instruction leaves when it is
  // abandoned, a younger pipe-1 instruction when a flush refetches it or, stale (below), after
  // its first W cycle: its unit's W stage has moved on, and its pc stays in the W register for
  // the refetch. E2 is empty while W holds (E1 stalls from the access's E2 cycle; a WFI's
  // first waiting cycle flushes E2).
  logic ext_stale_q;
  logic ext_stale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= '0;
      w_p1_older_o <= 1'b0;
    end else if (w_hold) begin
      w_valid_o[0] <= w_valid_o[0] && !retire[0] && !ext_abandon;
      w_valid_o[1] <= w_valid_o[1] && !retire[1] && !flush_o && !ext_stale;
    end else begin
      w_valid_o <= flush_o ? '0 : e2_valid_i;
      w_p1_older_o <= e2_p1_older_i;
    end
  end

  // The W registers load from E2 when W advances; the W load's response loads its result,
  // word and fault in the cycle the port presents it (from the port's response flop).
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_w_regs
    always_ff @(posedge clk_i) begin
      if (e2_valid_i[p] && !w_hold) begin
        w_reg_q[p] <= w_d[p];
      end else if ((p == 0) && ext_rsp) begin
        w_reg_q[p].result <= ext_rdata;
        w_reg_q[p].mem_rdata <= ext_word;
        w_reg_q[p].fwr.v <= 1'b0;
        if (ext_err) begin
          w_reg_q[p].exc <= 1'b1;
          w_reg_q[p].cause <= EXC_LOAD_ACCESS;
          w_reg_q[p].tval <= w_reg_q[p].mem_addr;
          w_reg_q[p].rd_we <= 1'b0;
          w_reg_q[p].frd_we <= 1'b0;
          w_reg_q[p].fwr <= '0;
          w_reg_q[p].mem_rmask <= 4'h0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_i[0] && !w_hold) begin
      w_rmask_hi_q <= w_rmask_hi_d;
      w_word_hi_q <= mem_e2_word_hi_i;
    end
  end

  // The W registers were loaded from E2 at the end of the last cycle (the first W cycle).
  logic w_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_new_q <= 1'b0;
    end else begin
      w_new_q <= !w_hold && !flush_o && (e2_valid_i != '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // External accesses (od_ext_access)
  // ------------------------------------------------------------------------------------------
  logic e2_ext;
  logic w_ext;
  logic w_abandonable;

  assign e2_ext = e2_valid_i[0] && e2_i[0].serial && !e2_i[0].exc;
  assign w_ext = w_valid_o[0] && w_reg_q[0].serial && !w_reg_q[0].exc;

  od_ext_access #(
    .Cfg       (Cfg),
    .req_t     (tcm_req_t),
    .rsp_t     (tcm_rsp_t),
    .biu_req_t (od_biu_req_t)
  ) u_ext_access (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .e2_valid_i      (e2_ext),
    .e2_store_i      (e2_i[0].mem_wmask != 4'h0),
    .e2_periph_i     (e2_i[0].periph),
    .e2_itcm_i       (e2_i[0].itcm),
    .e2_addr_i       (e2_i[0].mem_addr[31:2]),
    .e2_be_i         (e2_i[0].mem_rmask | e2_i[0].mem_wmask),
    .e2_pmp_fault_i  (e2_pmp_fault_i),
    .e2_issue_ok_i   (e2_issue_ok_i),
    .w_valid_i       (w_ext),
    .w_store_i       (w_reg_q[0].mem_wmask != 4'h0),
    .w_periph_i      (w_reg_q[0].periph),
    .w_itcm_i        (w_reg_q[0].itcm),
    .w_device_i      (w_reg_q[0].device),
    .w_addr_i        (w_reg_q[0].mem_addr),
    .w_size_i        (w_reg_q[0].mem_size),
    .w_unsigned_i    (w_reg_q[0].mem_unsigned),
    .w_be_i          (w_reg_q[0].mem_wmask | w_reg_q[0].mem_rmask),
    .w_wdata_i       (w_reg_q[0].mem_wdata),
    .w_issue_ok_i    (w_issue_ok_i),
    .w_irq_req_i     (irq_req_o),
    .priv_m_i        (ls_priv_o == PRIV_M),
    .abandon_i       (ext_abandon),
    .e2_wait_o       (ext_e2_wait_o),
    .w_wait_o        (ext_wait),
    .w_abandonable_o (w_abandonable),
    .rsp_o           (ext_rsp),
    .rdata_o         (ext_rdata),
    .word_o          (ext_word),
    .err_o           (ext_err),
    .wq_empty_o      (wq_empty_o),
    .periph_req_o    (periph_req_o),
    .periph_rsp_i    (periph_rsp_i),
    .itcm_req_o      (itcm_req_o),
    .itcm_rsp_i      (itcm_rsp_i),
    .biu_req_o       (biu_req_o),
    .biu_rsp_i       (biu_rsp_i),
    .biu_abandon_o   (biu_abandon_o)
  );

  assign ext_w_wait_o = ext_wait;
  assign ext_entry_wait_o = ext_wait && !w_abandonable;

  // A younger pipe-1 instruction of the MAC unit or the FPU cannot wait in W with the access
  // (their W stages advance every cycle): from the access's first W cycle it is stale (it
  // does not retire), and in the cycle the access retires fetch restarts at it, after the
  // access's commit (its pointer update and loop-count step). From flops.

  assign ext_stale = ext_stale_q ||
                     (w_new_q && ext_wait && w_valid_o[1] && !w_p1_older_o &&
                      (w_reg_q[1].unit inside {UNIT_MAC, UNIT_FPU}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ext_stale_q <= 1'b0;
    end else begin
      ext_stale_q <= ext_stale && w_hold && !flush_o;
    end
  end

  // The W view is the W registers: an external load's data is in them before it retires.
  always_comb begin
    w_o[0] = w_reg_q[0];
    w_o[1] = w_reg_q[1];
  end

  // W results offered to forwarding: the MAC unit's, never the FPU's; an external load's
  // data from the W register, as a DTCM load's.
  assign w_reg_o = w_reg_q;
  assign w_result_fwd_o[0] = w_reg_q[0].result;
  assign w_result_fwd_o[1] = (w_o[1].unit == UNIT_MAC) ? mac_gpr_i : w_o[1].result;

  // W results and flags: a MAC-unit instruction in pipe 1 takes them from the MAC unit.
  logic [31:0] w_result[NUM_SLOTS];

  always_comb begin
    w_result[0] = w_o[0].result;
    w_result[1] = w_o[1].result;
    if (w_o[1].unit == UNIT_MAC) begin
      w_result[1] = mac_gpr_i;
    end else if (w_o[1].unit == UNIT_FPU) begin
      w_result[1] = fpu_result_i;
    end
    w_fwr_o[0] = w_valid_o[0] ? w_o[0].fwr : '0;
    w_fwr_o[1] = w_valid_o[1] ? w_o[1].fwr : '0;
    if (w_o[1].unit == UNIT_MAC) begin
      w_fwr_o[1].z = mac_z_i;
      w_fwr_o[1].n = mac_n_i;
      w_fwr_o[1].v = mac_v_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Exceptions, retirement, CSRs, trap entry (od_commit)
  // ------------------------------------------------------------------------------------------
  // State the shadow stack saves on interrupt entry: loop registers, branch file, accumulators.
  od_sh_dsp_t           dsp_saved;
  logic [31:0]          csr_rdata;
  logic [31:0]          trap_pc;
  logic [31:0]          mepc;
  logic                 trap;
  logic [NUM_SLOTS-1:0] trapped;
  logic                 mret;
  logic                 fpu_accrue;     // the FP instruction of pipe 1 retires: accrue fflags
  logic                 commit_flush;   // trap, mret or FENCE.I from od_commit
  logic [31:0]          commit_flush_pc;
  logic                 lp_flush;       // LB control or a loop CSR write: refetch
  logic [31:0]          lp_flush_pc;
  logic                 entry;
  logic [31:0]          entry_cause;
  logic [IRQ_PRIO_W-1:0] entry_level;

  // An MRET in E2, from the E2 registers: the trap unit registers the level select with it.
  logic e2_mret;

  assign e2_mret = e2_valid_i[0] && !e2_i[0].exc && (e2_i[0].unit == UNIT_SYS) &&
                   (e2_i[0].sys_op == SYS_MRET);
  assign sleeping_o = sleeping;
  assign sleeping_wait_o = sleeping;

  always_comb begin
    dsp_saved.lp = lp_arch_i;
    dsp_saved.lbctl = lbctl_i;
    dsp_saved.flags = flags_saved_i;
    for (int unsigned i = 0; i < NUM_ACC; i++) begin
      dsp_saved.acc[i] = acc_i[i];
    end
  end

  assign fpu_accrue = retire[1] && (w_o[1].unit == UNIT_FPU);

  od_commit #(
    .Cfg(Cfg)
  ) u_commit (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .hwloop_hit_i       (lp_csr_hit_i),
    .hwloop_rdata_i     (lp_csr_rdata_i),
    .hwloop_we_o        (lp_csr_we_o),
    .pmp_hit_i          (pmp_csr_hit_i),
    .pmp_rdata_i        (pmp_csr_rdata_i),
    .pmp_we_o           (pmp_csr_we_o),
    .w_i                (w_o),
    .w_valid_i          (w_valid_o),
    .w_p1_older_i       (w_p1_older_o),
    .ext_wait_i         (ext_wait),
    .ext_abandonable_i  (w_abandonable),
    .ext_stale_i        (ext_stale),
    .dbg_halt_pend_i    (dbg_halt_pend_i),
    .ext_abandon_o      (ext_abandon),
    .irq_req_o          (irq_req_o),
    .busto_o            (busto_o),
    .retire_o           (retire),
    .trapped_o          (trapped),
    .trap_o             (trap),
    .mret_o             (mret),
    .flush_o            (commit_flush),
    .flush_pc_o         (commit_flush_pc),
    .fence_i_o          (fence_i_o),
    .replay_o           (replay_o),
    .trap_pc_o          (trap_pc),
    .mepc_o             (mepc),
    .csr_rdata_o        (csr_rdata),
    .priv_o             (priv_o),
    .ls_priv_o          (ls_priv_o),
    .dspstat_i          (dspstat_i),
    .dspflags_i         (dspflags_i),
    .dspxv_i            (dspxv_i),
    .dspstat_we_o       (dspstat_we_o),
    .dspflags_we_o      (dspflags_we_o),
    .dspxv_we_o         (dspxv_we_o),
    .dsp_wdata_o        (dsp_wdata_o),
    .fflags_acc_valid_i (fpu_accrue),
    .fflags_acc_i       (fpu_fflags_i),
    .frm_o              (frm_o),
    .lp_flush_i         (lp_flush),
    .lp_flush_pc_i      (lp_flush_pc),
    .irq_valid_i        (irq_valid_i && !irq_mask_i),
    .irq_id_i           (irq_id_i),
    .irq_level_i        (irq_level_i),
    .irq_handler_i      (irq_handler_i),
    .irq_handler_en_i   (irq_handler_en_i),
    .irq_pending_i      (irq_pending_i && !irq_mask_i),
    .irq_cur_level_o    (irq_cur_level_o),
    .irq_ack_o          (irq_ack_o),
    .irq_ack_id_o       (irq_ack_id_o),
    .irq_done_o         (irq_done_o),
    .irq_done_id_o      (irq_done_id_o),
    .irq_done_repend_o  (irq_done_repend_o),
    .dbg_wake_i         (irq_mask_i),
    .dbg_exec_i         (dbg_exec_i),
    .dbg_exc_o          (dbg_exc_o),
    .dbg_exc_cause_o    (dbg_exc_cause_o),
    .dbg_resume_i       (dbg_resume_i),
    .dbg_resume_pc_i    (dbg_resume_pc_i),
    .e2_mret_i          (e2_mret),
    .dsp_i              (dsp_saved),
    .dsp_restore_o      (dsp_restore_o),
    .dsp_restore_data_o (dsp_restore_data_o),
    .lp_clear_o         (lp_clear_o),
    .hpm_event_i        (hpm_event_i),
    .w_hold_o           (wfi_hold),
    .sleeping_o         (sleeping),
    .fs_off_o           (fs_off_o),
    .entry_o            (entry),
    .entry_cause_o      (entry_cause),
    .entry_level_o      (entry_level)
  );

  assign w_commit_o = retire[0] && w_o[0].store;

  // ------------------------------------------------------------------------------------------
  // Loop-unit commits and the flush from W
  // ------------------------------------------------------------------------------------------
  // LP.SETUP, LB.LOCK and LB.UNLOCK commit at W; LB control and writes of the loop CSRs
  // refetch the next instruction so that fetch sees the new loop and lock state. They never
  // coincide with a trap, mret or FENCE.I (all of them are pipe-0 instructions).
  assign lp_setup_o = retire[0] && w_o[0].loop_act && (w_o[0].insn[14:12] == 3'b110);
  assign lp_lock_o = retire[0] && w_o[0].loop_act && (w_o[0].insn[14:12] == 3'b111) &&
                     (w_o[0].insn[27:25] == 3'd0);
  assign lp_unlock_o = retire[0] && w_o[0].loop_act && (w_o[0].insn[14:12] == 3'b111) &&
                       (w_o[0].insn[27:25] == 3'd1);
  // A retiring watched access of pipe 0 refetches after the W pair; a flush of od_commit in the
  // same cycle (a trap of the pair's other instruction, an interrupt entry) has priority.
  logic [Cfg.dbg_watchpoints-1:0] wp_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_hit_q <= '0;
    end else if (!w_hold) begin
      wp_hit_q <= e2_valid_i[0] ? e2_wp_hit_i : '0;
    end
  end

  logic wp_flush;

  assign wp_hit_o = retire[0] ? wp_hit_q : '0;
  assign w_wp_pend_o = w_valid_o[0] ? wp_hit_q : '0;
  assign wp_flush = (wp_hit_o != '0);
  assign lp_flush = lp_lock_o || lp_unlock_o || lp_csr_we_o;
  // LB.LOCK and LB.UNLOCK pair: when a younger pipe-1 instruction retires with them, the
  // refetch starts after it.
  assign lp_flush_pc = (retire[1] && !w_p1_older_o) ? w_o[1].next_pc :
                       (lp_back_i ? lp_target_i : w_o[0].next_pc);
  assign flush_o = commit_flush || lp_flush || wp_flush;
  assign flush_pc_o = (lp_flush || !commit_flush) ? lp_flush_pc : commit_flush_pc;

  // ------------------------------------------------------------------------------------------
  // Register-file writes; the third integer port is the second destination of PLXY
  // ------------------------------------------------------------------------------------------
  logic [31:0] w_rd_data [NUM_SLOTS];
  logic        retire_u  [NUM_SLOTS];
  logic        trapped_u [NUM_SLOTS];
  logic        rd_we_u   [NUM_SLOTS];

  assign retire_o = retire;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_rf_write
    assign retire_u[p] = retire[p] && !dbg_exec_i;
    assign trapped_u[p] = trapped[p] && !dbg_exec_i;
    assign rd_we_u[p] = rf_we_o[p];
    assign w_rd_data[p] = (w_o[p].unit == UNIT_CSR) ? csr_rdata : w_result[p];
    assign rf_we_o[p] = retire[p] && w_o[p].rd_we;
    assign rf_waddr_o[p] = w_o[p].rd;
    assign rf_wdata_o[p] = w_rd_data[p];
  end
  assign rf_we_o[2] = retire[0] && w_o[0].rd2_we;
  assign rf_waddr_o[2] = w_o[0].rd2;
  assign rf_wdata_o[2] = w_o[0].result2;

  // FP register file writes: FLW data of pipe 0, FPU result of pipe 1.
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_frf_write
    assign frf_we_o[p] = retire[p] && w_o[p].frd_we;
    assign frf_waddr_o[p] = w_o[p].rd;
    assign frf_wdata_o[p] = w_result[p];
  end

  // ------------------------------------------------------------------------------------------
  // Retirement port
  // ------------------------------------------------------------------------------------------
  od_retire u_retire (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .w_i           (w_o),
    .w_p1_older_i  (w_p1_older_o),
    .w_rmask_hi_i  (w_rmask_hi_q),
    .w_rdata_hi_i  (w_word_hi_q),
    .retire_i      (retire_u),
    .trapped_i     (trapped_u),
    .rd_we_i       (rd_we_u),
    .rd_wdata_i    (w_rd_data),
    .rd2_we_i      (rf_we_o[2]),
    .frd_we_i      (frf_we_o),
    .frd_wdata_i   (frf_wdata_o),
    .trap_i        (trap && !dbg_exec_i),
    .trap_pc_i     (trap_pc),
    .mret_i        (mret),
    .mepc_i        (mepc),
    .priv_i        (priv_o),
    .entry_i       (entry),
    .entry_cause_i (entry_cause),
    .entry_level_i (entry_level),
    .rvfi_o        (rvfi_o)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A replaying load and a held access never retire; an instruction that does not enter E2
  // (a refetch) never reaches W.
  a_replay_no_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(retire[0] && (w_o[0].replay || w_hold))));
  // W holds only with E2 empty, but in a flush cycle.
  a_hold_e2_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_hold && (e2_valid_i != '0)) || flush_o));
  // A queued store retires exactly when it enters the write queue; a peripheral store retires
  // in its first W cycle.
  a_ext_store_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_ext && (w_reg_q[0].mem_wmask != 4'h0)) || (retire[0] == !ext_wait)));
  // An E2 external load whose request may leave is never flushed in that cycle: its read
  // would be performed for an instruction that does not reach W (e2_issue_ok_i excludes every
  // flush from W, an interrupt entry included).
  a_e2_ext_no_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e2_ext && (e2_i[0].mem_wmask == 4'h0) && e2_issue_ok_i && !e2_pmp_fault_i) ||
     !flush_o));
  // A lone instruction in W sits in the pipe its order bit names.
  a_w_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_valid_o == 2'b10) || w_p1_older_o));
  // FP results are written only by FLW (pipe 0: from a DTCM, or performed at W) and the FPU
  // (pipe 1).
  a_frd_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((!frf_we_o[0] || w_o[0].load || w_o[0].serial) &&
     (!frf_we_o[1] || (w_o[1].unit == UNIT_FPU))));
  // The two instructions of a W pair never write the same static flag.
  a_sflag_pair_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_fwr_o[0].sflag_we && w_fwr_o[1].sflag_we) ||
     (w_fwr_o[0].sflag_idx != w_fwr_o[1].sflag_idx)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
