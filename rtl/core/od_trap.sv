// od_trap: interrupt part of the trap unit: entry at an instruction boundary of W, late
// arrival, running level and source, shadow stack (od_shadow_stack), tail-chaining, the
// overflow and refill exceptions with their saved trap state, and SHSTAT, SHWSEL, SHWDATA.
// Entry, cycle t: the controller's request (irq_valid_i, with mie.MEIE and mstatus.MIE or U
// mode; no handler's trap state saved: entry_ok_o, from flops) is taken after the instructions
// that retire at W in t (or before a CSR, FENCE or loop-unit instruction or an abandonable
// external load in W, sys_in_w_i), unless W holds an exception, an MRET or a held access (a
// divide never delays it). mepc = next pc of the youngest retiring instruction, else the pc of
// the instruction the entry comes before, else arch_pc_q (next pc of the last retirement, W
// flush or debug resume). irq_take_o pushes a frame and acknowledges; with
// the stack full irq_ovf_o raises EXC_SHADOW_OVERFLOW (no acknowledge). While an entry is
// under way (its handler's first instruction has not retired) a request re-vectors it
// (revector_o: no push, the entered source withdrawn with irq_done_repend_o). MRET of a
// handler: the controller compares with the top frame's level (selected by ret_sel_q, a flop
// set in the MRET's E2 cycle); a request that beats it tail-chains (tail_o), else the frame
// is popped (pop_o). An entry, re-vector and tail-chain make both loops inactive
// (lp_clear_o). With every frame spilled, refill_o makes that MRET trap (cause 24, mtval 1).
// A synchronous exception in a handler saves its mepc, mcause, MPIE, MPP (saved_q); the
// matching MRET reloads them. Outputs are combinational from the registers and W; updates at
// the end of t. od_csr forms the handler address (handler table entry or mtvec).
module od_trap
  import od_pkg::*;
  import od_core_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // interrupt controller
  input  logic                  irq_valid_i,
  input  logic [IRQ_ID_W-1:0]   irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  output logic [IRQ_PRIO_W:0]   cur_level_o,    // 0 thread mode, {1, L} a handler of level L
  output logic                  irq_ack_o,
  output logic [IRQ_ID_W-1:0]   irq_ack_id_o,
  output logic                  irq_done_o,
  output logic [IRQ_ID_W-1:0]   irq_done_id_o,
  output logic                  irq_done_repend_o,  // the done withdraws an entry (re-vector)
  // CSR state (od_csr)
  input  logic                  mstatus_mie_i,
  input  logic                  mpie_i,
  input  od_priv_e              mpp_i,
  input  od_priv_e              priv_i,
  input  logic                  meie_i,
  input  logic [31:0]           mepc_i,
  input  logic [31:0]           mcause_i,
  // W stage
  input  logic                  boundary_ok_i,  // no exception, MRET or held access in W
  input  logic                  retire_any_i,   // an instruction retires (final)
  input  logic                  dec_retire_i,   // ... would retire with an entry taken
  input  logic [31:0]           w_next_pc_i,    // next pc of the youngest of dec_retire_i
  input  logic [31:0]           retire_pc_i,    // next pc of the youngest retiring (final)
  input  logic                  sys_in_w_i,     // CSR, FENCE or loop-unit insn in W pipe 0
  input  logic [31:0]           sys_pc_i,       // its pc: mepc of an entry taken before it
  input  logic                  mret_i,         // an MRET retires
  input  logic                  e2_mret_i,      // an MRET is in E2 (from the E2 registers)
  input  logic                  refill_trap_i,  // the MRET traps for a refill (refill_o)
  input  logic                  exc_take_i,     // a synchronous exception is taken at W
  input  logic                  flush_i,        // flush from W this cycle, to flush_pc_i
  input  logic [31:0]           flush_pc_i,
  input  logic                  dbg_resume_i,   // the debugger's resume or step redirect
  input  logic [31:0]           dbg_resume_pc_i,
  // decisions of this cycle
  output logic                  entry_ok_o,     // a boundary of W takes an entry (flops)
  output logic                  irq_take_o,
  output logic                  irq_ovf_o,
  output logic                  revector_o,     // re-vector of the entry under way
  output logic [6:0]            irq_cause_o,    // IRQ_EXT_BASE + irq_id_i
  output logic [31:0]           irq_epc_o,
  output logic                  tail_o,
  output logic                  pop_o,
  output logic                  refill_o,       // an interrupt-return MRET must trap
  output logic                  mret_load_o,    // after this MRET: load the values below
  output logic [31:0]           mret_mepc_o,
  output logic [31:0]           mret_mcause_o,
  output logic                  mret_mpie_o,
  output od_priv_e              mret_mpp_o,
  // DSP state: saved one cycle after an entry, restored at a pop or tail-chain
  input  od_sh_dsp_t            dsp_i,
  output logic                  dsp_restore_o,
  output od_sh_dsp_t            dsp_restore_data_o,
  output logic                  lp_clear_o,     // both hardware loops inactive (with the flush)
  // CSRs SHSTAT, SHWSEL, SHWDATA: read values and committed writes
  output logic [31:0]           shstat_o,
  output logic [31:0]           shwsel_o,
  output logic [31:0]           shwdata_o,
  input  logic                  shstat_we_i,
  input  logic                  shwsel_we_i,
  input  logic                  shwdata_we_i,
  input  logic [31:0]           csr_wdata_i,
  // entry report for the retirement port
  output logic                  entry_o,
  output logic [31:0]           entry_cause_o,
  output logic [IRQ_PRIO_W-1:0] entry_level_o
);

  localparam int unsigned PtrW = od_shadow_ptr_w(Cfg);
  localparam logic [1:0] CmdDrop = 2'd1;
  localparam logic [1:0] CmdInsert = 2'd2;
  localparam logic [IRQ_PRIO_W:0] LevelThread = '0;

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic [IRQ_PRIO_W:0]   level_q;      // running level: [4] in a handler, [3:0] its level
  logic [IRQ_ID_W-1:0]   id_q;
  logic [31:0]           arch_pc_q;    // next pc after the last retired instruction
  logic                  started_q;    // an instruction has retired since reset
  logic                  wait_q;       // entered; the handler's first instruction not retired
  logic                  ret_sel_q;    // an MRET is in W: compare with the top frame's level
  logic                  ovf_q;        // an overflow or refill exception is being handled
  logic                  saved_q;      // the running handler's trap state is in save_*_q
  logic [3:0]            xnest_q;      // exceptions above the saved one, MRET not yet done
  logic                  xsat_q;       // an exception at xnest_q = 15 was not counted
  logic                  refill_q;
  logic [7:0]            spilled_q;
  logic [4:0]            wsel_q;
  logic [31:0]           save_mepc_q;
  logic [31:0]           save_mcause_q;
  logic                  save_mpie_q;
  od_priv_e              save_mpp_q;

  // ------------------------------------------------------------------------------------------
  // Shadow stack
  // ------------------------------------------------------------------------------------------
  od_sh_trap_t     push_trap;
  od_sh_trap_t     top_trap;
  od_sh_dsp_t      top_dsp;
  logic [PtrW-1:0] depth;
  logic            empty;
  logic            full;
  logic            drop;
  logic            insert;
  logic [31:0]     win_rdata;

  assign push_trap.mepc = mepc_i;
  assign push_trap.mcause = mcause_i;
  assign push_trap.mpie = mpie_i;
  assign push_trap.mpp_m = (mpp_i == PRIV_M);
  assign push_trap.level = level_q;
  assign push_trap.id = id_q;

  assign drop = shstat_we_i && (csr_wdata_i[31:30] == CmdDrop);
  assign insert = shstat_we_i && (csr_wdata_i[31:30] == CmdInsert) && (spilled_q != '0);

  od_shadow_stack #(
    .Cfg(Cfg)
  ) u_shadow_stack (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (irq_take_o),
    .push_trap_i (push_trap),
    .dsp_i       (dsp_i),
    .pop_i       (pop_o),
    .top_trap_o  (top_trap),
    .top_dsp_o   (top_dsp),
    .depth_o     (depth),
    .empty_o     (empty),
    .full_o      (full),
    .drop_i      (drop),
    .insert_i    (insert),
    .win_sel_i   (wsel_q),
    .win_rdata_o (win_rdata),
    .win_we_i    (shwdata_we_i),
    .win_wdata_i (csr_wdata_i)
  );

  // ------------------------------------------------------------------------------------------
  // Entry at a boundary, and the re-vector of an entry under way
  // ------------------------------------------------------------------------------------------
  logic irq_enabled;
  logic take;
  logic under_way;

  assign irq_enabled = irq_valid_i && meie_i && (mstatus_mie_i || (priv_i == PRIV_U));
  // While a handler's trap state is saved, its exception handler runs to its MRET with no
  // entry. entry_ok_o holds an external load's request back (od_ext_access): with such a load
  // in W that has not left, boundary_ok_i is 1, so every cycle with entry_ok_o takes an entry.
  assign entry_ok_o = irq_enabled && started_q && !saved_q;
  assign take = entry_ok_o && boundary_ok_i;
  // An entry under way whose handler has retired nothing: a request, which beats the entered
  // level, replaces it in the same frame.
  assign under_way = wait_q && !dec_retire_i;
  assign irq_take_o = take && !under_way && !full;
  assign irq_ovf_o = take && !under_way && full;
  assign revector_o = take && under_way;
  assign irq_cause_o = IRQ_EXT_BASE + 7'(irq_id_i);
  assign irq_epc_o = dec_retire_i ? w_next_pc_i : (sys_in_w_i ? sys_pc_i : arch_pc_q);

  // ------------------------------------------------------------------------------------------
  // Interrupt return: tail-chain, pop, refill; return of a spill or refill handler
  // ------------------------------------------------------------------------------------------
  logic irq_ret;
  logic in_handler;
  logic tail_enabled;
  logic saved_ret;     // the MRET returns from the exception that saved the trap state
  logic save;          // the trap of this cycle saves the running handler's trap state

  // The trap unit's own state, never mcause, tells an interrupt return from an exception
  // return: mcause is overwritten by every exception and may be written by software.
  assign in_handler = level_q[IRQ_PRIO_W] && !saved_q;
  assign irq_ret = mret_i && in_handler;
  assign saved_ret = mret_i && saved_q && (xnest_q == '0);
  assign save = !saved_q &&
                (irq_ovf_o || refill_trap_i || (exc_take_i && level_q[IRQ_PRIO_W]));
  // The controller compares against the level being returned to in the MRET's W cycle. The
  // select is a flop set in the MRET's E2 cycle, so the request never waits for the W decode.
  assign cur_level_o = (ret_sel_q && in_handler && !empty) ? top_trap.level : level_q;
  assign tail_enabled = irq_valid_i && meie_i && (mpie_i || (mpp_i == PRIV_U));
  assign tail_o = irq_ret && !empty && tail_enabled;
  assign pop_o = irq_ret && !empty && !tail_enabled;
  assign refill_o = in_handler && empty && (spilled_q != '0);

  assign mret_load_o = saved_ret || pop_o;
  assign mret_mepc_o = saved_q ? save_mepc_q : top_trap.mepc;
  assign mret_mcause_o = saved_q ? save_mcause_q : top_trap.mcause;
  assign mret_mpie_o = saved_q ? save_mpie_q : top_trap.mpie;
  assign mret_mpp_o = saved_q ? save_mpp_q : (top_trap.mpp_m ? PRIV_M : PRIV_U);

  // A tail-chained handler starts from the state of the interrupted context, as if it had
  // interrupted it directly; the frame stays.
  assign dsp_restore_o = pop_o || tail_o;
  assign dsp_restore_data_o = top_dsp;

  // Both hardware loops are inactive in the handler of an entry, re-vector or tail-chain; the
  // hardware-loop unit clears its architectural registers one cycle later, after the capture.
  assign lp_clear_o = irq_take_o || revector_o || tail_o;

  // ------------------------------------------------------------------------------------------
  // Controller handshake
  // ------------------------------------------------------------------------------------------
  assign irq_ack_o = irq_take_o || revector_o || tail_o;
  assign irq_ack_id_o = irq_id_i;
  assign irq_done_o = ((pop_o || tail_o) && level_q[IRQ_PRIO_W]) || revector_o;
  assign irq_done_id_o = id_q;
  assign irq_done_repend_o = revector_o;

  assign entry_o = irq_take_o || irq_ovf_o || revector_o || tail_o;
  assign entry_cause_o = {1'b1, 24'h0, irq_cause_o};
  assign entry_level_o = irq_level_i;

  // ------------------------------------------------------------------------------------------
  // CSR read values
  // ------------------------------------------------------------------------------------------
  always_comb begin
    shstat_o = '0;
    shstat_o[3:0] = 4'(depth);
    shstat_o[7:4] = 4'(Cfg.shadow_depth);
    shstat_o[8] = ovf_q;
    shstat_o[9] = refill_q;
    // HEXC: saved by an exception other than the overflow and refill exceptions
    shstat_o[10] = saved_q && !ovf_q;
    shstat_o[11] = xsat_q;
    shstat_o[15:12] = xnest_q;
    shstat_o[23:16] = spilled_q;
  end
  assign shwsel_o = 32'(wsel_q);
  assign shwdata_o = win_rdata;

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= LevelThread;
      id_q <= '0;
      started_q <= 1'b0;
      wait_q <= 1'b0;
      ret_sel_q <= 1'b0;
      ovf_q <= 1'b0;
      saved_q <= 1'b0;
      xnest_q <= '0;
      xsat_q <= 1'b0;
      refill_q <= 1'b0;
      spilled_q <= '0;
      wsel_q <= '0;
    end else begin
      if (retire_any_i || flush_i) begin
        started_q <= 1'b1;
      end
      // An MRET in E2 that no flush removes is in W in the next cycle (E2 never stalls).
      ret_sel_q <= e2_mret_i && !flush_i;
      if (irq_take_o || irq_ovf_o || revector_o || tail_o) begin
        wait_q <= 1'b1;
      end else if (retire_any_i || exc_take_i) begin
        wait_q <= 1'b0;
      end
      if (irq_take_o || revector_o || tail_o) begin
        level_q <= {1'b1, irq_level_i};
        id_q <= irq_id_i;
      end else if (pop_o) begin
        level_q <= top_trap.level;
        id_q <= top_trap.id;
      end
      if (save) begin
        saved_q <= 1'b1;
        xnest_q <= '0;
        xsat_q <= 1'b0;
        ovf_q <= irq_ovf_o || refill_trap_i;
        refill_q <= refill_trap_i;
      end else if (saved_ret) begin
        saved_q <= 1'b0;
        xsat_q <= 1'b0;
        ovf_q <= 1'b0;
        refill_q <= 1'b0;
      end else if (saved_q && exc_take_i && (xnest_q == '1)) begin
        // the count saturates: the exception is taken but not counted
        xsat_q <= 1'b1;
      end else if (saved_q && exc_take_i) begin
        // nested exceptions behave as the privileged architecture defines: no save
        xnest_q <= xnest_q + 4'd1;
      end else if (saved_q && mret_i && (xnest_q != '0)) begin
        xnest_q <= xnest_q - 4'd1;
      end
      if (drop && !empty && (spilled_q != '1)) begin
        spilled_q <= spilled_q + 8'd1;
      end else if (insert && !full) begin
        spilled_q <= spilled_q - 8'd1;
      end
      if (shwsel_we_i) begin
        wsel_q <= csr_wdata_i[4:0];
      end
    end
  end

  // Trap state of the running handler, saved when an exception is taken in it.
  always_ff @(posedge clk_i) begin
    if (save) begin
      save_mepc_q <= mepc_i;
      save_mcause_q <= mcause_i;
      save_mpie_q <= mpie_i;
      save_mpp_q <= mpp_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arch_pc_q <= '0;
    end else if (flush_i) begin
      arch_pc_q <= flush_pc_i;
    end else if (dbg_resume_i) begin
      // the halted pc, which a DBG_DPC write may have changed (the pipeline is idle)
      arch_pc_q <= dbg_resume_pc_i;
    end else if (retire_any_i) begin
      arch_pc_q <= retire_pc_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // Entry, overflow, re-vector, tail-chain and pop are exclusive; a tail-chain needs an MRET.
  a_entry_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {irq_take_o, irq_ovf_o, revector_o, tail_o, pop_o}
  )));
  a_tail_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!tail_o || mret_i));
  // An acknowledge only with the controller's request.
  a_ack_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_ack_o || irq_valid_i));
  // A re-vector replaces an entry of a handler: the running level is a handler's.
  a_revector_handler :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!revector_o || level_q[IRQ_PRIO_W]));
  a_level_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown({level_q, ovf_q})));
  // The overflow and refill exceptions are handled with the trap state saved; no entry then.
  a_ovf_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ovf_q || saved_q));
  a_no_take_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(irq_take_o || irq_ovf_o || revector_o) || !saved_q));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): tail-chain, pop, overflow and
  // refill of the shadow stack.
  c_tail_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (tail_o));
  c_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (pop_o));
  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (irq_ovf_o));
  c_refill :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (refill_o));
`endif

endmodule
