// od_trap: interrupt part of the trap unit: entry at an instruction boundary of W, running
// level and source, shadow stack (od_shadow_stack), tail-chaining and the overflow and refill
// exceptions with their saved trap state, and the CSRs SHSTAT, SHWSEL and SHWDATA.
// Entry rule, cycle t: the controller's request (irq_valid_i, with mie.MEIE and mstatus.MIE
// or U mode) is taken after the instructions that retire at W in t, unless W holds an
// exception, a CSR or a system instruction, or the first instruction of the previous entry
// has not yet retired. mepc = next pc of the youngest retiring instruction, else of the last
// one retired (arch_pc_q). E2, E1, D and the front end are squashed and replayed (a divide is
// killed); committed stores keep draining. irq_take_o pushes a frame and acknowledges the
// source; with the stack full, irq_ovf_o raises EXC_SHADOW_OVERFLOW instead (no acknowledge:
// the source stays pending). MRET of an interrupt handler (mcause[31], mret_i at W): the
// level compared is the top frame's (cur_level_o); a request that beats it is tail-chained
// (tail_o: no pop, the frame's flags and accumulators restored, new mcause and level), else
// the frame is popped (pop_o: all of its DSP part restored, loops included). An entry and a
// tail-chain make both hardware loops inactive (lp_clear_o). With every frame spilled,
// refill_o makes that MRET trap (cause 24, mtval 1). An MRET is an interrupt return when the
// running level is raised and no handler trap state is saved; a synchronous exception
// (exc_take_i) in a handler saves the handler's mepc, mcause, MPIE and MPP (saved_q) and the
// MRET that matches it (xnest_q counts the exceptions nested above it) reloads them.
// Outputs are combinational from the registers and the W stage; updates at the end of t.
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
  input  logic [5:0]            irq_id_i,
  input  logic [IRQ_PRIO_W-1:0] irq_level_i,
  output logic [IRQ_PRIO_W-1:0] cur_level_o,
  output logic                  irq_ack_o,
  output logic [5:0]            irq_ack_id_o,
  output logic                  irq_done_o,
  output logic [5:0]            irq_done_id_o,
  // CSR state (od_csr)
  input  logic                  mstatus_mie_i,
  input  logic                  mpie_i,
  input  od_priv_e              mpp_i,
  input  od_priv_e              priv_i,
  input  logic                  meie_i,
  input  logic [31:0]           mepc_i,
  input  logic [31:0]           mcause_i,
  // W stage
  input  logic                  boundary_ok_i,  // no exception, CSR or system instruction in W
  input  logic                  retire_any_i,
  input  logic [31:0]           w_next_pc_i,    // next pc of the youngest retiring instruction
  input  logic                  mret_i,         // an MRET retires
  input  logic                  mret_w_i,       // an MRET is in W (from the W registers only)
  input  logic                  refill_trap_i,  // the MRET traps for a refill (refill_o)
  input  logic                  exc_take_i,     // a synchronous exception is taken at W
  input  logic                  wfi_wait_i,     // a WFI waits for its wake-up: no entry
  input  logic                  flush_i,        // flush from W this cycle, to flush_pc_i
  input  logic [31:0]           flush_pc_i,
  // decisions of this cycle
  output logic                  irq_take_o,
  output logic                  irq_ovf_o,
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

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  logic [IRQ_PRIO_W-1:0] level_q;
  logic [5:0]            id_q;
  logic [31:0]           arch_pc_q;    // next pc after the last retired instruction
  logic                  started_q;    // an instruction has retired since reset
  logic                  wait_q;       // entered; the handler's first instruction not retired
  logic                  resume_q;     // popped; the instruction at mepc not yet retired
  logic                  ovf_q;        // an overflow or refill exception is being handled
  logic                  saved_q;      // the running handler's trap state is in save_*_q
  logic [3:0]            xnest_q;      // exceptions above the saved one, MRET not yet done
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
  // Entry at a boundary
  // ------------------------------------------------------------------------------------------
  logic irq_enabled;
  logic take;

  assign irq_enabled = irq_valid_i && meie_i && (mstatus_mie_i || (priv_i == PRIV_U));
  // While a handler's trap state is saved, its exception handler runs to its MRET with no
  // entry; a WFI that waits is re-fetched and takes the entry when it is back in W. After a
  // pop, the interrupted instruction retires first, so a cancelled divide makes progress.
  assign take = irq_enabled && boundary_ok_i && started_q && !saved_q && !wfi_wait_i &&
                (!(wait_q || resume_q) || retire_any_i);
  assign irq_take_o = take && !full;
  assign irq_ovf_o = take && full;
  assign irq_cause_o = IRQ_EXT_BASE + 7'(irq_id_i);
  assign irq_epc_o = retire_any_i ? w_next_pc_i : arch_pc_q;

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
  assign in_handler = (level_q != '0) && !saved_q;
  assign irq_ret = mret_i && in_handler;
  assign saved_ret = mret_i && saved_q && (xnest_q == '0);
  assign save = !saved_q && (irq_ovf_o || refill_trap_i || (exc_take_i && (level_q != '0)));
  // The controller compares against the level being returned to in the MRET's W cycle. The
  // W registers alone select it (not the retirement, which depends on the request).
  assign cur_level_o = (mret_w_i && in_handler && !empty) ? top_trap.level : level_q;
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

  // Both hardware loops are inactive in the handler of an entry or a tail-chain; the
  // hardware-loop unit clears its architectural registers one cycle later, after the capture.
  assign lp_clear_o = irq_take_o || tail_o;

  // ------------------------------------------------------------------------------------------
  // Controller handshake
  // ------------------------------------------------------------------------------------------
  assign irq_ack_o = irq_take_o || tail_o;
  assign irq_ack_id_o = irq_id_i;
  assign irq_done_o = (pop_o || tail_o) && (level_q != '0);
  assign irq_done_id_o = id_q;

  assign entry_o = irq_take_o || irq_ovf_o || tail_o;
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
      level_q <= '0;
      id_q <= '0;
      started_q <= 1'b0;
      wait_q <= 1'b0;
      resume_q <= 1'b0;
      ovf_q <= 1'b0;
      saved_q <= 1'b0;
      xnest_q <= '0;
      refill_q <= 1'b0;
      spilled_q <= '0;
      wsel_q <= '0;
    end else begin
      if (retire_any_i || flush_i) begin
        started_q <= 1'b1;
      end
      if (irq_take_o || irq_ovf_o || tail_o) begin
        wait_q <= 1'b1;
      end else if (retire_any_i) begin
        wait_q <= 1'b0;
      end
      // Forward progress: the instruction at mepc retires (a replayed divide completes)
      // before the next entry; the popping MRET itself retires in the cycle of the pop.
      if (pop_o) begin
        resume_q <= 1'b1;
      end else if (retire_any_i || exc_take_i) begin
        resume_q <= 1'b0;
      end
      if (irq_take_o || tail_o) begin
        level_q <= irq_level_i;
        id_q <= irq_id_i;
      end else if (pop_o) begin
        level_q <= top_trap.level;
        id_q <= top_trap.id;
      end
      if (save) begin
        saved_q <= 1'b1;
        xnest_q <= '0;
        ovf_q <= irq_ovf_o || refill_trap_i;
        refill_q <= refill_trap_i;
      end else if (saved_ret) begin
        saved_q <= 1'b0;
        ovf_q <= 1'b0;
        refill_q <= 1'b0;
      end else if (saved_q && exc_take_i && (xnest_q != '1)) begin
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
    end else if (retire_any_i) begin
      arch_pc_q <= w_next_pc_i;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // Entry, overflow and tail-chain are exclusive; a tail-chain needs an MRET.
  a_entry_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {irq_take_o, irq_ovf_o, tail_o, pop_o}
  )));
  a_tail_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!tail_o || mret_i));
  // An acknowledge only with the controller's request.
  a_ack_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_ack_o || irq_valid_i));
  // A running handler has a non-zero level.
  a_level_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown({level_q, ovf_q})));
  // The overflow and refill exceptions are handled with the trap state saved; no entry then.
  a_ovf_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ovf_q || saved_q));
  a_no_take_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(irq_take_o || irq_ovf_o) || !saved_q));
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
