// od_commit: W stage of the core: exceptions known only at W (ECALL, EBREAK, mret privilege,
// CSR access), the choice of the instructions that retire or trap in program order, trap
// entry and return, FENCE.I, and the CSR file (od_csr) with the CSR instruction of the pair.
//
// Exceptions are precise: the older W instruction with an exception traps and the younger is
// squashed; a younger one with an exception traps after the older retires. flush_o (trap, mret,
// FENCE.I or a PMP CSR write, after which fetch is checked again) squashes E2, E1, D and the front
// end in the same cycle and redirects fetch to flush_pc_o. Combinational from the W registers; the
// CSR file updates at the end of the cycle (DSPSTAT, DSPFLAGS: branch file). FP flags of the W
// instruction go to fflags; frm_o is the rounding mode. Interrupts (od_trap): an entry is taken
// after this cycle's retiring instructions, or before a CSR, system or loop-unit instruction or an
// abandonable external load in W (which then does not retire and runs again), when W holds no
// exception, MRET or waiting device load (irq_req_o, flops: such a boundary takes the request); it
// flushes like a trap, as does a re-vector. An MRET of a handler pops the shadow stack or
// tail-chains; one that finds every frame spilled traps with EXC_SHADOW_OVERFLOW (mtval 1). WFI
// retires when an external interrupt is pending and enabled (irq_pending_i or the request,
// mie.MEIE) or a debug halt is requested; until then it holds W (w_hold_o; its first waiting cycle
// flushes after it) and sleeping_o, a flop, stalls E1. dbg_exec_i (an injected W instruction): no
// counter, trap-unit or flush effect; MRET is illegal; an exception takes no trap and is reported
// on dbg_exc_o with its cause.
module od_commit
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // hardware-loop and loop-buffer CSRs, held by the hardware-loop unit
  input  logic                 hwloop_hit_i,
  input  logic [31:0]          hwloop_rdata_i,
  output logic                 hwloop_we_o,
  // PMP CSRs, held by the PMP unit
  input  logic                 pmp_hit_i,
  input  logic [31:0]          pmp_rdata_i,
  output logic                 pmp_we_o,
  // W registers
  input  od_ex_t               w_i [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] w_valid_i,
  input  logic                 w_p1_older_i,
  // external access of the pipe-0 W instruction (od_ext_access, from flops): it waits (it
  // neither retires nor traps); it is a load an entry or a halt may be taken before; the
  // younger pipe-1 instruction of its pair is stale (of the MAC unit or the FPU): it does not
  // retire and is refetched after the access retires
  input  logic                 ext_wait_i,
  input  logic                 ext_abandonable_i,
  input  logic                 ext_stale_i,
  input  logic                 dbg_halt_pend_i,  // a debug halt request waits (flops)
  output logic                 ext_abandon_o,    // the load leaves W without retiring
  output logic                 irq_req_o,        // a boundary of W takes an entry (flops)
  output logic [15:0]          busto_o,          // BUSTO: data-read timeout in cycles
  // retirement
  output logic [NUM_SLOTS-1:0] retire_o,
  output logic [NUM_SLOTS-1:0] trapped_o,
  output logic                 trap_o,
  output logic                 mret_o,
  output logic                 flush_o,
  output logic [31:0]          flush_pc_o,
  output logic                 fence_i_o,      // the flush is a FENCE.I
  output logic                 replay_o,       // the flush replays a load from its own pc
  output logic [31:0]          trap_pc_o,
  output logic [31:0]          mepc_o,
  // CSR file
  output logic [31:0]          csr_rdata_o,
  output od_priv_e             priv_o,
  output od_priv_e             ls_priv_o,      // privilege of loads and stores (MPRV)
  input  logic [31:0]          dspstat_i,
  input  logic [31:0]          dspflags_i,
  input  logic [31:0]          dspxv_i,
  output logic                 dspstat_we_o,
  output logic                 dspflags_we_o,
  output logic                 dspxv_we_o,
  output logic [31:0]          dsp_wdata_o,
  // F extension: flags of the FP instruction retiring in W, dynamic rounding mode
  input  logic                 fflags_acc_valid_i,
  input  logic [4:0]           fflags_acc_i,
  output logic [2:0]           frm_o,
  // flush from W by the hardware-loop unit (LB.LOCK, LB.UNLOCK, loop CSR write), to its pc
  input  logic                  lp_flush_i,
  input  logic [31:0]           lp_flush_pc_i,
  // interrupt controller
  input  logic                  irq_valid_i,
  input  logic [IRQ_ID_W-1:0]   irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  input  logic [31:0]           irq_handler_i,     // the winner's handler table entry
  input  logic                  irq_handler_en_i,
  input  logic                  irq_pending_i,  // mip.MEIP: an eligible source above the level
  output logic [IRQ_PRIO_W:0]   irq_cur_level_o,
  output logic                  irq_ack_o,
  output logic [IRQ_ID_W-1:0]   irq_ack_id_o,
  output logic                  irq_done_o,
  output logic [IRQ_ID_W-1:0]   irq_done_id_o,
  output logic                  irq_done_repend_o,
  input  logic                  dbg_wake_i,     // a debug halt is requested: WFI retires
  input  logic                  dbg_exec_i,     // the W instruction is injected by the debugger
  output logic                  dbg_exc_o,      // ... and raises an exception (no trap)
  output od_exc_cause_e         dbg_exc_cause_o,
  input  logic                  dbg_resume_i,   // resume or step: fetch restarts at the pc
  input  logic [31:0]           dbg_resume_pc_i,
  // E2 and E1 facts for the trap unit
  input  logic                  e2_mret_i,      // an MRET is in E2
  // shadow stack: DSP state
  input  od_sh_dsp_t            dsp_i,
  output logic                  dsp_restore_o,
  output od_sh_dsp_t            dsp_restore_data_o,
  output logic                  lp_clear_o,
  // events of the event counters
  input  logic [HPM_NUM_EVENTS-1:0] hpm_event_i,
  // a WFI waits for an interrupt: it holds W (w_hold_o), sleeping_o from a flop
  output logic                  w_hold_o,
  output logic                  sleeping_o,
  // mstatus.FS = Off: F instructions are illegal in D
  output logic                  fs_off_o,
  // interrupt entry, for the retirement port
  output logic                  entry_o,
  output logic [31:0]           entry_cause_o,
  output logic [IRQ_PRIO_W-1:0] entry_level_o
);

  od_priv_e             priv;
  logic [31:0]          csr_rdata;
  logic                 csr_illegal;
  logic                 csr_valid;
  logic [31:0]          trap_pc;
  logic [31:0]          mepc;
  logic [NUM_SLOTS-1:0] w_exc;
  od_exc_cause_e        w_cause [NUM_SLOTS];
  logic [31:0]          w_tval  [NUM_SLOTS];
  logic                 wo;         // pipe of the older W instruction
  logic                 wy;
  logic                 take_older;
  logic                 take_younger;
  logic                 trap;
  logic                 trap_pipe;
  logic [NUM_SLOTS-1:0] retire;
  logic [NUM_SLOTS-1:0] trapped;
  logic                 mret;
  logic                 fence_i;
  logic                 refill;     // an interrupt-return MRET finds every frame spilled

  assign csr_valid = w_valid_i[0] && (w_i[0].unit == UNIT_CSR) && !w_i[0].exc;

  // Exceptions known only at W: system calls, mret privilege, CSR access.
  always_comb begin
    for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
      w_exc[p] = w_i[p].exc;
      w_cause[p] = w_i[p].cause;
      w_tval[p] = w_i[p].tval;
    end
    if (!w_i[0].exc && (w_i[0].unit == UNIT_SYS)) begin
      unique case (w_i[0].sys_op)
        SYS_ECALL: begin
          w_exc[0] = 1'b1;
          w_cause[0] = (priv == PRIV_M) ? EXC_ECALL_M : EXC_ECALL_U;
          w_tval[0] = '0;
        end
        SYS_EBREAK: begin
          w_exc[0] = 1'b1;
          w_cause[0] = EXC_BREAKPOINT;
          w_tval[0] = '0;
        end
        SYS_WFI: begin
          w_exc[0] = (priv != PRIV_M);
          w_cause[0] = EXC_ILLEGAL;
          w_tval[0] = w_i[0].insn;
        end
        SYS_MRET: begin
          // An interrupt return with every frame spilled traps to the refill handler. The
          // debugger's MRET is refused as an illegal instruction: a halted program's mstatus,
          // privilege and shadow stack are not the debugger's to return from.
          w_exc[0] = (priv != PRIV_M) || refill || dbg_exec_i;
          w_cause[0] = ((priv != PRIV_M) || dbg_exec_i) ? EXC_ILLEGAL : EXC_SHADOW_OVERFLOW;
          w_tval[0] = ((priv != PRIV_M) || dbg_exec_i) ? w_i[0].insn : 32'd1;
        end
        default: ;
      endcase
    end
    if (csr_illegal) begin
      w_exc[0] = 1'b1;
      w_cause[0] = EXC_ILLEGAL;
      w_tval[0] = w_i[0].insn;
    end
  end

  // A load that replays (partial store-buffer forwarding) and an access held at W neither
  // retire nor trap; everything younger than them is squashed (only pipe 0 holds either).
  logic [NUM_SLOTS-1:0] stop;
  logic                 replay;
  logic                 meie;
  logic                 wfi;        // a WFI is in W and may retire
  logic                 wfi_sleep;  // ... but no interrupt is pending and enabled
  logic                 wfi_hold_q; // a WFI held W in the last cycle

  // WFI issues alone, so it is the only instruction of its W pair. The request is a subset
  // of the pending condition one cycle earlier, so an entry is never kept from a WFI.
  assign wfi = w_valid_i[0] && !w_exc[0] && (w_i[0].unit == UNIT_SYS) &&
               (w_i[0].sys_op == SYS_WFI);
  assign wfi_sleep = wfi && !(((irq_pending_i || irq_valid_i) && meie) || dbg_wake_i);
  assign replay = w_valid_i[0] && w_i[0].replay && !w_exc[0];
  assign stop[0] = w_valid_i[0] && !w_exc[0] && (w_i[0].replay || ext_wait_i || wfi_sleep);
  assign stop[1] = ext_stale_i;

  assign wo = w_p1_older_i;
  assign wy = !w_p1_older_i;
  assign take_older = w_valid_i[wo] && w_exc[wo];
  assign take_younger = w_valid_i[wy] && w_exc[wy] && !take_older && !stop[wo];
  assign trap = take_older || take_younger;
  assign trap_pipe = take_older ? wo : wy;

  // An exception of an injected instruction is reported to the debugger and takes no trap:
  // exc_take is the trap the CSR file, the trap unit and the flush see.
  logic exc_take;

  assign exc_take = trap && !dbg_exec_i;
  assign dbg_exc_o = trap && dbg_exec_i;
  assign dbg_exc_cause_o = w_cause[trap_pipe];

  logic [NUM_SLOTS-1:0] retire_pre;  // without an entry before the pipe-0 instruction
  logic [NUM_SLOTS-1:0] retire_bef;  // with it: only an older pipe-1 instruction retires
  logic                 sys_in_w;     // an entry comes before the pipe-0 instruction
  logic                 kill;        // ... and one is taken

  always_comb begin
    retire_pre = '0;
    trapped = '0;
    retire_pre[wo] = w_valid_i[wo] && !w_exc[wo] && !stop[wo];
    trapped[wo] = take_older;
    retire_pre[wy] = w_valid_i[wy] && !w_exc[wy] && !take_older && !stop[wo] && !stop[wy];
    trapped[wy] = take_younger;
  end

  // A CSR, system (not MRET or WFI) or loop-unit instruction in W does not delay an entry:
  // the entry is taken before it, and it is replayed after the return.
  // An external load that waits at W and has not left (or is a load from memory) does not
  // delay an entry either: the entry is taken before it and it runs again after the return. A
  // debug halt request takes the same load out of W (a flush to its pc; the halt follows).
  logic dbg_ext_flush;

  assign sys_in_w = (w_valid_i[0] && !w_exc[0] && !stop[0] &&
                     (w_i[0].unit inside {UNIT_CSR, UNIT_SYS, UNIT_LOOP}) &&
                     !((w_i[0].unit == UNIT_SYS) && (w_i[0].sys_op inside {SYS_WFI, SYS_MRET})))
                    || ext_abandonable_i;
  assign dbg_ext_flush = ext_abandonable_i && dbg_halt_pend_i && !dbg_exec_i && !kill;
  assign retire_bef = {retire_pre[1] && w_p1_older_i, 1'b0};
  assign retire = (kill || dbg_ext_flush) ? retire_bef : retire_pre;
  assign ext_abandon_o = ext_abandonable_i && (kill || dbg_ext_flush);

  assign mret = retire[0] && (w_i[0].unit == UNIT_SYS) && (w_i[0].sys_op == SYS_MRET);
  assign fence_i = retire[0] && (w_i[0].unit == UNIT_SYS) && (w_i[0].sys_op == SYS_FENCE_I);

  // ------------------------------------------------------------------------------------------
  // Interrupts and the shadow stack
  // ------------------------------------------------------------------------------------------
  logic                  refill_trap;
  logic                  mret_w;
  logic                  ls_priv_change;  // an mstatus write changes the load privilege
  logic                  boundary_ok;
  logic [NUM_SLOTS-1:0]  retire_run;  // retirement of the program's instructions
  logic                  retire_any;
  logic                  irq_take;
  logic                  irq_req;
  logic                  irq_ovf;
  logic                  revector;
  logic                  dec_retire;
  logic [31:0]           dec_next_pc;
  logic                  fs_change;
  logic [6:0]            irq_cause;
  logic [31:0]           irq_epc;
  logic                  tail;
  logic                  pop;
  logic                  mret_load;
  logic [31:0]           mret_mepc;
  logic [31:0]           mret_mcause;
  logic                  mret_mpie;
  od_priv_e              mret_mpp;
  logic                  mstatus_mie;
  logic                  mpie;
  od_priv_e              mpp;
  logic [31:0]           mcause;
  logic [31:0]           shstat;
  logic [31:0]           shwsel;
  logic [31:0]           shwdata;
  logic                  shstat_we;
  logic                  shwsel_we;
  logic                  shwdata_we;
  logic                  csr_trap;
  logic                  csr_irq;
  logic [6:0]            csr_cause;
  logic [31:0]           csr_tval;
  logic [31:0]           csr_epc;

  // An MRET in W, from the W registers only (the retirement depends on the request).
  assign mret_w = w_valid_i[0] && !w_i[0].exc && (w_i[0].unit == UNIT_SYS) &&
                  (w_i[0].sys_op == SYS_MRET);
  assign refill_trap = exc_take && trapped[0] && (w_i[0].unit == UNIT_SYS) &&
                       (w_i[0].sys_op == SYS_MRET) && (priv == PRIV_M);
  // An MRET is a return (od_trap tail-chains it); a held or replaying access completes
  // before any entry. A WFI that retires lets the entry follow it (mepc = the pc after it).
  assign boundary_ok = !trap && ((stop == '0) || ext_abandonable_i) && !mret_w;
  // The trap unit and the counters see only the program's instructions: an injected one
  // neither retires for them (no arch pc, progress or instret update) nor flushes.
  assign retire_run = dbg_exec_i ? '0 : retire;
  assign retire_any = retire_run[0] || retire_run[1];
  // The retirement the entry decision assumes: without the instruction it comes before.
  assign dec_retire = sys_in_w ? retire_bef[1] : (retire_pre[0] || retire_pre[1]);
  assign dec_next_pc = sys_in_w ? w_i[1].next_pc :
                       (retire_pre[wy] ? w_i[wy].next_pc : w_i[wo].next_pc);
  assign kill = sys_in_w && (irq_take || irq_ovf || revector);

  od_trap #(
    .Cfg(Cfg)
  ) u_trap (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .irq_valid_i        (irq_valid_i),
    .irq_id_i           (irq_id_i),
    .irq_level_i        (irq_level_i),
    .cur_level_o        (irq_cur_level_o),
    .irq_ack_o          (irq_ack_o),
    .irq_ack_id_o       (irq_ack_id_o),
    .irq_done_o         (irq_done_o),
    .irq_done_id_o      (irq_done_id_o),
    .irq_done_repend_o  (irq_done_repend_o),
    .mstatus_mie_i      (mstatus_mie),
    .mpie_i             (mpie),
    .mpp_i              (mpp),
    .priv_i             (priv),
    .meie_i             (meie),
    .mepc_i             (mepc),
    .mcause_i           (mcause),
    .boundary_ok_i      (boundary_ok),
    .retire_any_i       (retire_any),
    .dec_retire_i       (dec_retire),
    .w_next_pc_i        (dec_next_pc),
    .retire_pc_i        (retire[wy] ? w_i[wy].next_pc : w_i[wo].next_pc),
    .sys_in_w_i         (sys_in_w),
    .sys_pc_i           (w_i[0].pc),
    .mret_i             (mret),
    .e2_mret_i          (e2_mret_i && !dbg_exec_i),
    .refill_trap_i      (refill_trap),
    .exc_take_i         (exc_take),
    .flush_i            ((flush_o || lp_flush_i) && !dbg_exec_i),
    .flush_pc_i         (lp_flush_i ? lp_flush_pc_i : flush_pc_o),
    .dbg_resume_i       (dbg_resume_i),
    .dbg_resume_pc_i    (dbg_resume_pc_i),
    .entry_ok_o         (irq_req),
    .irq_take_o         (irq_take),
    .irq_ovf_o          (irq_ovf),
    .revector_o         (revector),
    .irq_cause_o        (irq_cause),
    .irq_epc_o          (irq_epc),
    .tail_o             (tail),
    .pop_o              (pop),
    .refill_o           (refill),
    .mret_load_o        (mret_load),
    .mret_mepc_o        (mret_mepc),
    .mret_mcause_o      (mret_mcause),
    .mret_mpie_o        (mret_mpie),
    .mret_mpp_o         (mret_mpp),
    .dsp_i              (dsp_i),
    .dsp_restore_o      (dsp_restore_o),
    .dsp_restore_data_o (dsp_restore_data_o),
    .lp_clear_o         (lp_clear_o),
    .shstat_o           (shstat),
    .shwsel_o           (shwsel),
    .shwdata_o          (shwdata),
    .shstat_we_i        (shstat_we),
    .shwsel_we_i        (shwsel_we),
    .shwdata_we_i       (shwdata_we),
    .csr_wdata_i        (dsp_wdata_o),
    .entry_o            (entry_o),
    .entry_cause_o      (entry_cause_o),
    .entry_level_o      (entry_level_o)
  );

  // The CSR file sees an exception, an interrupt entry or an overflow as one trap.
  assign csr_trap = exc_take || irq_take || irq_ovf;
  assign csr_irq = !trap && (irq_take || tail || revector);
  assign csr_cause = trap ? 7'(w_cause[trap_pipe]) :
                     ((irq_take || tail || revector) ? irq_cause : 7'(EXC_SHADOW_OVERFLOW));
  assign csr_tval = trap ? w_tval[trap_pipe] : 32'h0;
  assign csr_epc = trap ? w_i[trap_pipe].pc : irq_epc;

  // The first waiting cycle of a WFI flushes the younger instructions and refetches after
  // it; the next one then waits in D (E1 stalls on sleeping_o) until the WFI retires. An
  // injected instruction's exception flushes without a trap (to its next pc, which the resume
  // redirects again): the flush drops what it left behind, a faulting store's uncommitted
  // store-buffer entry and its speculative pointer update.
  assign flush_o = exc_take || dbg_exc_o || mret || fence_i || pmp_we_o || ls_priv_change ||
                   fs_change || irq_take || irq_ovf || revector || replay ||
                   (wfi_sleep && !wfi_hold_q) || dbg_ext_flush || (ext_stale_i && retire[0]);
  assign flush_pc_o = (csr_trap || tail || revector) ? trap_pc :
                      (mret ? mepc : ((replay || dbg_ext_flush) ? w_i[0].pc :
                                      (ext_stale_i ? w_i[1].pc : w_i[0].next_pc)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfi_hold_q <= 1'b0;
    end else begin
      wfi_hold_q <= wfi_sleep;
    end
  end
  assign w_hold_o = wfi_sleep;
  assign sleeping_o = wfi_hold_q;
  assign fence_i_o = fence_i;
  assign replay_o = replay && !csr_trap;

  od_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hwloop_hit_i   (hwloop_hit_i),
    .hwloop_rdata_i (hwloop_rdata_i),
    .hwloop_we_o    (hwloop_we_o),
    .pmp_hit_i      (pmp_hit_i),
    .pmp_rdata_i    (pmp_rdata_i),
    .pmp_we_o       (pmp_we_o),
    .csr_valid_i   (csr_valid),
    .csr_cancel_i  (kill),
    .csr_debug_i   (dbg_exec_i),
    .csr_op_i      (w_i[0].csr_op),
    .csr_addr_i    (w_i[0].csr_addr),
    .csr_wdata_i   (w_i[0].csr_wdata),
    .csr_write_i   (w_i[0].csr_write),
    .csr_rdata_o   (csr_rdata),
    .csr_illegal_o (csr_illegal),
    .trap_i        (csr_trap),
    .trap_irq_i    (csr_irq),
    .trap_cause_i  (csr_cause),
    .trap_tval_i   (csr_tval),
    .trap_epc_i    (csr_epc),
    .mret_i        (mret),
    .mret_load_i   (mret_load),
    .mret_mepc_i   (mret_mepc),
    .mret_mcause_i (mret_mcause),
    .mret_mpie_i   (mret_mpie),
    .mret_mpp_i    (mret_mpp),
    .tail_i        (tail),
    .revector_i    (revector),
    .handler_i     (irq_handler_i),
    .handler_en_i  (irq_handler_en_i),
    .trap_pc_o     (trap_pc),
    .mepc_o        (mepc),
    .priv_o        (priv),
    .ls_priv_o     (ls_priv_o),
    .ls_priv_change_o (ls_priv_change),
    .meip_i        (irq_pending_i),
    .mstatus_mie_o (mstatus_mie),
    .mpie_o        (mpie),
    .mpp_o         (mpp),
    .meie_o        (meie),
    .busto_o       (busto_o),
    .mcause_o      (mcause),
    .shstat_i      (shstat),
    .shwsel_i      (shwsel),
    .shwdata_i     (shwdata),
    .shstat_we_o   (shstat_we),
    .shwsel_we_o   (shwsel_we),
    .shwdata_we_o  (shwdata_we),
    .instret_inc_i (2'(retire[0]) + 2'(retire[1])),
    .instret_stop_i(dbg_exec_i),
    .hpm_event_i   (hpm_event_i),
    .fflags_acc_valid_i (fflags_acc_valid_i),
    .fflags_acc_i  (fflags_acc_i),
    .fp_reg_we_i   ((retire[0] && w_i[0].frd_we) || (retire[1] && w_i[1].frd_we)),
    .fs_off_o      (fs_off_o),
    .fs_change_o   (fs_change),
    .frm_o         (frm_o),
    .dspstat_i     (dspstat_i),
    .dspflags_i    (dspflags_i),
    .dspxv_i       (dspxv_i),
    .dspstat_we_o  (dspstat_we_o),
    .dspflags_we_o (dspflags_we_o),
    .dspxv_we_o    (dspxv_we_o),
    .dsp_wdata_o   (dsp_wdata_o)
  );

  assign irq_req_o = irq_req;
  assign retire_o = retire;
  assign trapped_o = trapped;
  assign trap_o = trap;
  assign mret_o = mret;
  // trap_pc_o and mepc_o are the next pc of a trapped instruction and of a retiring MRET.
  assign trap_pc_o = trap_pc;
  assign mepc_o = tail ? trap_pc : mepc;
  assign csr_rdata_o = csr_rdata;
  assign priv_o = priv;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Only pipe 0 holds instructions that may trap at W.
  a_pipe1_no_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_valid_i[1] && w_exc[1])));
  // An instruction retires or traps, never both; a trap names one instruction.
  a_retire_trap_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((retire & trapped) == '0));
  // A pop and a tail-chain happen only with a retiring MRET.
  a_pop_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(pop || tail) || mret));
  a_trap_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!trap || $onehot(trapped)));
  // An injected instruction never returns from a trap, and its exception traps nothing.
  a_dbg_no_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(dbg_exec_i && mret)));
  a_dbg_no_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(dbg_exec_i && csr_trap)));
  // An abandonable external load never waits for an entry: in every cycle irq_req_o holds its
  // request back, the entry is taken before it (boundary_ok is 1 with such a load in W).
  a_entry_before_ext :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(irq_req && ext_abandonable_i) || (kill && ext_abandon_o)));
  // Nor does it wait for a halt: a halt request takes it out of W in every cycle it is held.
  a_halt_before_ext :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(dbg_halt_pend_i && ext_abandonable_i && !dbg_exec_i) || ext_abandon_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule


