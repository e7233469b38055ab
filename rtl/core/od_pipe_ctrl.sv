// od_pipe_ctrl: the stall, kill and flush control of the back end, and its event counts.
//
// E1 stall: an OR of conditions formed from flops only (a divide or FDIV.S/FSQRT.S in E1
// without its result, a registered DTCM refusal of a bank the E1 load claims, an external
// access in E2 that will wait at W, an external access or a WFI waiting at W). While E1
// stalls, D issues nothing and E1 keeps its instructions. No late signal of E1 (an address
// compare, a forwarded value, a grant) reaches it. External accesses: e2_issue_ok_o lets the
// request of an E2 load leave when nothing older can flush it (from the W and E2 registers:
// no W exception, replay, CSR, system or loop-unit instruction, watchpoint hit or external
// store; no exception of the older E2 instruction; no interrupt request that W would take; no
// debug halt request), w_issue_ok_o the request of a W load (no halt request; od_ext_access
// also holds a W load back in every cycle in which W takes an interrupt entry before it).
// Redirect: a mispredict (or LP.SETUP) resolved by an E1 instruction in its first E1 cycle
// redirects the front end in that cycle, whatever E1 waits for; the older E1 instruction wins
// and kills the younger one; a flush from W (trap, interrupt, MRET, FENCE.I, refetching CSR
// write, replay) overrides it; then the debug redirect; last the refetch of a cut
// instruction from D in its issue cycle (to its own pc with no_pred). The redirect is late in
// its cycle; the front end registers it, and d_squash_o (a flop) drops D's instructions in the
// next cycle, before the front end has been cleared. Events: one bit per od_hpm_event_e value
// for the event counters, registered (an event of cycle t is on hpm_event_o in t + 1).
module od_pipe_ctrl
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // stall conditions, each formed from flops
  input  logic                      div_wait_i,     // DIV in E1 without its result
  input  logic                      fdiv_wait_i,    // FDIV.S or FSQRT.S in E1 without its result
  input  logic                      refused_i,      // the E1 load claims a refused DTCM bank
  input  logic                      ext_e2_wait_i,  // an external access in E2 will wait
  input  logic                      ext_w_wait_i,   // an external access waits at W
  input  logic                      sleeping_i,     // a WFI waits at W
  // external accesses: the E2 and W registers, pending events (all flops)
  // (only a few fields of the E2 and W registers are read here)
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [NUM_SLOTS-1:0]      e2_valid_i,
  input  logic                      e2_p1_older_i,
  input  od_ex_t                    e2_i [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0]      w_valid_i,
  input  od_ex_t                    w_i [NUM_SLOTS],
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                      w_wp_pend_i,    // a watchpoint hit of the W access
  input  logic                      irq_req_i,      // a boundary of W takes an entry (flops)
  input  logic                      dbg_halt_pend_i,
  output logic                      e2_issue_ok_o,
  output logic                      w_issue_ok_o,
  // E1 resolution (late in the cycle)
  input  logic [NUM_SLOTS-1:0]      e1_mispredict_i,  // next pc differs from the prediction
  input  logic [NUM_SLOTS-1:0]      e1_refetch_i,     // ... because the instruction is cut
  input  logic [31:0]               e1_next_pc_i [NUM_SLOTS],
  input  logic                      e1_p1_older_i,
  // W
  input  logic                      w_flush_i,
  input  logic [31:0]               w_flush_pc_i,
  input  logic                      w_fence_i_i,
  input  logic                      w_replay_i,
  input  logic [NUM_SLOTS-1:0]      w_retire_i,
  // debug run control
  input  logic                      dbg_redirect_i,
  input  logic [31:0]               dbg_redirect_pc_i,
  // D: refetch of a cut instruction in its issue cycle
  input  logic                      d_refetch_i,
  input  logic [31:0]               d_refetch_pc_i,
  // D: why the older D instruction did not issue (valid while E1 does not stall)
  input  logic                      d_empty_i,
  input  logic                      d_load_use_i,
  input  logic                      d_mul_use_i,
  input  logic                      d_other_dep_i,
  input  logic                      d_sb_full_i,
  input  logic                      d_pair_refused_i,
  // control
  output logic                      e1_stall_o,
  output logic                      e1_first_o,     // E1 holds its instructions' first cycle
  output logic                      e1_redirect_o,  // an E1 instruction redirects this cycle
  output logic [NUM_SLOTS-1:0]      e1_kill_o,      // squashed by the older E1 instruction
  output logic                      d_squash_o,     // D issues nothing (cycle after a redirect)
  output od_redirect_t              redirect_o,
  // event counters
  output logic [HPM_NUM_EVENTS-1:0] hpm_event_o
);

  localparam int unsigned EvIdxW = od_clog2(HPM_NUM_EVENTS);

  logic                 first_q;
  logic                 squash_q;
  logic [NUM_SLOTS-1:0] mispredict;
  logic                 o1;

  // ------------------------------------------------------------------------------------------
  // Stall: a flat OR of registered conditions
  // ------------------------------------------------------------------------------------------
  logic serial_wait;

  assign serial_wait = ext_e2_wait_i || ext_w_wait_i || sleeping_i;
  assign e1_stall_o = div_wait_i || fdiv_wait_i || refused_i || serial_wait;

  // ------------------------------------------------------------------------------------------
  // Issue of an external load: nothing older can flush it (flops only)
  // ------------------------------------------------------------------------------------------
  logic w_can_flush;
  logic e2_older_exc;

  assign w_can_flush = (w_valid_i[0] &&
                        (w_i[0].exc || w_i[0].replay || w_wp_pend_i ||
                         (w_i[0].unit inside {UNIT_CSR, UNIT_SYS, UNIT_LOOP}) ||
                         (w_i[0].serial && (w_i[0].mem_wmask != 4'h0)))) ||
                       (w_valid_i[1] && w_i[1].exc);
  assign e2_older_exc = e2_valid_i[1] && e2_p1_older_i && e2_i[1].exc;
  assign w_issue_ok_o = !dbg_halt_pend_i;
  assign e2_issue_ok_o = !irq_req_i && !dbg_halt_pend_i && !w_can_flush && !e2_older_exc;

  // E1 takes new instructions at the end of every cycle it does not stall.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      squash_q <= 1'b0;
    end else begin
      first_q <= !e1_stall_o;
      squash_q <= redirect_o.valid;
    end
  end

  assign e1_first_o = first_q;
  assign d_squash_o = squash_q;

  // ------------------------------------------------------------------------------------------
  // Redirect and kill
  // ------------------------------------------------------------------------------------------
  assign o1 = e1_p1_older_i;
  assign mispredict = first_q ? e1_mispredict_i : '0;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_kill
    assign e1_kill_o[p] = (p != 32'(o1)) && mispredict[o1];
  end

  assign e1_redirect_o = (mispredict != '0) && !w_flush_i;

  always_comb begin
    redirect_o = '0;
    if (w_flush_i) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = w_flush_pc_i;
      redirect_o.fence_i = w_fence_i_i;
    end else if (mispredict != '0) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = mispredict[o1] ? e1_next_pc_i[o1] : e1_next_pc_i[!o1];
      redirect_o.no_pred = mispredict[o1] ? e1_refetch_i[o1] : e1_refetch_i[!o1];
    end else if (dbg_redirect_i) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = dbg_redirect_pc_i;
    end else if (d_refetch_i) begin
      redirect_o.valid = 1'b1;
      redirect_o.pc = d_refetch_pc_i;
      redirect_o.no_pred = 1'b1;
    end
  end

  // The refetch of a cut instruction taken from D (no older redirect in its cycle).
  logic d_refetch_taken;
  assign d_refetch_taken = d_refetch_i && !w_flush_i && (mispredict == '0) && !dbg_redirect_i;

  // ------------------------------------------------------------------------------------------
  // Events. D reasons count only in cycles E1 accepts; each cycle in one reason at most.
  // ------------------------------------------------------------------------------------------
  logic                      d_open;
  logic [HPM_NUM_EVENTS-1:0] event_d;

  assign d_open = !e1_stall_o && !squash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hpm_event_o <= '0;
    end else begin
      hpm_event_o <= event_d;
    end
  end

  always_comb begin
    event_d = '0;
    event_d[EvIdxW'(HPM_SB_FULL)] = d_open && d_sb_full_i;
    event_d[EvIdxW'(HPM_LOAD_USE)] = d_open && !d_sb_full_i && d_load_use_i;
    event_d[EvIdxW'(HPM_MUL_USE)] = d_open && !d_sb_full_i && !d_load_use_i && d_mul_use_i;
    event_d[EvIdxW'(HPM_OTHER_DEP)] = d_open && !d_sb_full_i && !d_load_use_i && !d_mul_use_i &&
                                 d_other_dep_i;
    event_d[EvIdxW'(HPM_FETCH_EMPTY)] = !e1_stall_o && (d_empty_i || squash_q);
    event_d[EvIdxW'(HPM_PAIR_REFUSED)] = d_open && d_pair_refused_i;
    event_d[EvIdxW'(HPM_MISPREDICT)] = e1_redirect_o || d_refetch_taken;
    event_d[EvIdxW'(HPM_TCM_REFUSED)] = refused_i;
    event_d[EvIdxW'(HPM_DIV_BUSY)] = div_wait_i;
    event_d[EvIdxW'(HPM_FDIV_BUSY)] = fdiv_wait_i;
    event_d[EvIdxW'(HPM_REPLAY)] = w_replay_i;
    event_d[EvIdxW'(HPM_SERIAL_WAIT)] = serial_wait;
    event_d[EvIdxW'(HPM_FLUSH_W)] = w_flush_i && !w_replay_i;
    event_d[EvIdxW'(HPM_DUAL_RETIRE)] = (w_retire_i == '1);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // At most one instruction of a pair is killed, and never the older one.
  a_kill_younger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e1_kill_o[o1]));
  // A refetch is a redirect to the instruction's own pc: it always counts as a mispredict.
  a_refetch_mispredict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((e1_refetch_i & ~e1_mispredict_i) == '0));
  // A cut instruction issues only from D slot 0 with E1 open, so its refetch never meets a
  // stall.
  a_d_refetch_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!d_refetch_i || !e1_stall_o));
  // The stall does not depend on this cycle's redirect: a stalled E1 can still redirect once.
  a_redirect_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e1_redirect_o || first_q));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {e1_stall_o, redirect_o.valid, first_q, squash_q}
  )));
`endif

endmodule
