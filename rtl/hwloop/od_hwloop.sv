// od_hwloop: hardware-loop unit of the back end: two nested loops and the loop-buffer lock.
// W (architectural): LPSTARTk, LPENDk, LPCOUNTk and LBCTL. LP.SETUP writes loop k when it
// commits; a committed instruction decrements the loops its E1 step decremented (e1_dec_o,
// carried to W as w_dec_i); only an instruction that changes the loop registers at W before
// its own step (a loop CSR write, an interrupt return) is stepped again at W, unless injected
// by the debugger (w_inject_i: its write commits with no step). CSR writes of 0x804..0x80A and
// 0x80C, reads (csr_rdata_o), LB.LOCK and LB.UNLOCK are performed here (LBCTL: LOCK and NOFILL
// flops, UNLOCK_ALL a W-cycle pulse, LOCKED the loop buffer's registered count).
// E1 (speculative, exact in program order): a copy of the loop registers that every
// instruction leaving E1 steps. From it the E1 instructions learn whether a back edge follows
// them (e1_back_o, e1_target_o), an LP.SETUP is checked (e1_setup_bad_o: trapped at W) and
// applied, and the front end is given the loop state to restore on every redirect (restore_o):
// after a flush from W the architectural state of this cycle's commit, after an E1 redirect
// the E1 copy after the instructions that stay. Shadow stack: arch_o is the architectural
// state; an entry or tail-chain (irq_clear_i, with the flush of its W cycle t) reloads the E1
// and front-end copies with both loops inactive in t, and the architectural registers and
// LBCTL.LOCK at the end of t + 1, after the shadow stack captured them. A return (irq_restore_i,
// MRET at W) loads the frame's loops before the MRET's step, and LBCTL.LOCK; NOFILL is kept.
// Timing: registered count flags (0, 1, 2) in both copies, one subtract per loop and cycle;
// LP.SETUP reaches the front end with its E1 redirect, the W copy at its W's end.
module od_hwloop
  import od_pkg::*;
  import od_hwloop_pkg::*;
#(
  // width of the loop buffer's locked-line count (od_clog2(Cfg.lb_lines + 1))
  parameter int unsigned LockCntW = od_clog2(OD_CFG_NPU_CONTROL.lb_lines + 1)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // E1: the instructions of pipes 0 and 1; e1_older_i is the pipe of the older one
  input  logic                 e1_older_i,
  input  logic [NUM_SLOTS-1:0] e1_valid_i,         // valid and without an exception from D
  input  logic [31:0]          e1_pc_i [NUM_SLOTS],
  input  logic                 e1_setup_i,         // pipe 0: LP.SETUP whose predicate holds
  input  logic                 e1_setup_idx_i,
  input  logic [31:0]          e1_setup_offset_i,  // byte offset of the last body instruction
  input  logic [31:0]          e1_setup_count_i,
  output logic                 e1_setup_bad_o,     // illegal set-up: EXC_HWLOOP_SETUP at W
  output logic [NUM_SLOTS-1:0] e1_back_o,          // a back edge follows the instruction
  output logic [31:0]          e1_target_o [NUM_SLOTS],
  output logic [NUM_HWLOOPS-1:0] e1_dec_o [NUM_SLOTS],  // loops the instruction decrements
  input  logic                 e1_adv_i,           // E1 moves to E2 at the end of the cycle
  input  logic [NUM_SLOTS-1:0] e1_kill_i,          // squashed by the older E1 instruction
  // W: committed instructions of pipes 0 and 1; w_older_i is the pipe of the older one (the
  // commits need no order: their decrements were decided in E1)
  input  logic                 w_older_i,
  input  logic [NUM_SLOTS-1:0] w_retire_i,
  input  logic                 w_inject_i,         // the W instruction is the debugger's
  input  logic [31:0]          w_pc_i [NUM_SLOTS],
  input  logic [NUM_HWLOOPS-1:0] w_dec_i [NUM_SLOTS],   // e1_dec_o of the W instructions
  input  logic                 w_setup_i,          // pipe 0: LP.SETUP with its predicate true
  input  logic                 w_setup_idx_i,
  input  logic [31:0]          w_setup_offset_i,
  input  logic [31:0]          w_setup_count_i,
  input  logic                 w_lb_lock_i,        // pipe 0: LB.LOCK commits
  input  logic                 w_lb_unlock_i,      // pipe 0: LB.UNLOCK commits
  // CSR access at W (pipe 0; CSR instructions issue alone)
  input  logic [11:0]          csr_addr_i,
  output logic                 csr_hit_o,          // csr_addr_i is a loop or loop-buffer CSR
  output logic [31:0]          csr_rdata_o,
  input  logic                 csr_we_i,           // committed write of csr_wdata_i
  input  logic [31:0]          csr_wdata_i,
  output logic                 w_back_o,           // pipe 0 commit takes a back edge (after
  output logic [31:0]          w_target_o,         // its CSR write) to w_target_o
  input  logic                 flush_i,            // flush from W this cycle
  // shadow stack: save, clear on entry, restore on return (W cycle of the entry or MRET)
  output od_lp_set_t           arch_o,             // architectural loop registers
  input  logic                 irq_clear_i,        // entry or tail-chain: loops inactive
  input  logic                 irq_restore_i,      // interrupt return: load the frame's loops
  input  od_lp_set_t           irq_restore_data_i,
  input  logic                 irq_restore_lbctl_i, // the frame's LBCTL.LOCK
  // front end: loop state to restore with every redirect, loop-buffer control (LBCTL.LOCK and
  // LBCTL.NOFILL from flops, the unlock-all pulse) and its count of locked lines (a flop)
  output od_lp_set_t           restore_o,
  output logic                 lb_lock_on_fill_o,
  output logic                 lb_unlock_all_o,
  output logic                 lb_nofill_o,
  input  logic [LockCntW-1:0]  lb_locked_i
);

  // LBCTL fields (registers chapter)
  localparam int unsigned LbctlLock = 0;
  localparam int unsigned LbctlUnlockAll = 1;
  localparam int unsigned LbctlNofill = 2;
  localparam int unsigned LbctlLockedLsb = 16;
  localparam int unsigned LbctlLockedW = 8;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  od_lp_set_t      arch_q;
  od_lp_set_t      arch_d;
  od_lp_flagset_t  arch_f_q;      // count flags of arch_q
  od_lp_flagset_t  arch_f_d;
  od_lp_set_t      e1_q;
  od_lp_set_t      e1_d;
  od_lp_flagset_t  e1_f_q;        // count flags of e1_q
  od_lp_flagset_t  e1_f_d;
  logic            lbctl_lock_q;    // LBCTL.LOCK: lock-on-fill
  logic            lbctl_lock_d;
  logic            lbctl_nofill_q;  // LBCTL.NOFILL: misses do not allocate
  logic            lbctl_nofill_d;
  logic            lbctl_we;        // committed CSR write of LBCTL
  logic [31:0]     lbctl_rdata;
  // E1, in program order, on run records. Pipe 1 is stepped once as the older instruction
  // (from e1_q) and once as the younger (after pipe 0), so that no signal depends on itself
  // through the order mux.
  od_lp_runs_t     e1_run;
  od_lp_run_step_t e1_p1a_step;
  od_lp_runs_t     e1_p1a_post;   // after pipe 1 as the older instruction
  od_lp_runs_t     e1_p0_pre;
  od_lp_runs_t     e1_p0_set;     // with the LP.SETUP of pipe 0 applied
  od_lp_run_step_t e1_p0_step;
  od_lp_runs_t     e1_p0_post;
  od_lp_run_step_t e1_p1b_step;   // pipe 1 as the younger instruction
  od_lp_runs_t     e1_p1b_post;
  od_lp_runs_t     e1_post_older; // after the older instruction only
  od_lp_runs_t     e1_post_both;  // after both
  od_lp_runs_t     e1_post;
  logic [31:0]     e1_setup_start;
  logic [31:0]     e1_setup_last;
  logic            e1_outer_active;
  logic            e1_in_outer;
  logic [1:0]      e1_start_cmp;  // {le, ge} of pc + 4 against LPSTART1
  logic [1:0]      e1_last_cmp;   // {le, ge} of pc + offset against LPEND1
  // W: the carried decrements, and the step of an instruction that writes the loop registers
  od_lp_runs_t     w_run;
  od_lp_runs_t     w_dec_run;     // after the carried decrements of this cycle's commits
  logic            w_rewrite;     // pipe 0 changes the loop registers before its own step
  od_lp_runs_t     w_p0_set;      // with the CSR write or the interrupt return applied
  od_lp_run_step_t w_p0_step;
  od_lp_runs_t     w_csr_state;
  od_lp_set_t      w_pre_regs;    // the registers before pipe 0's write (its CSR write)
  od_lp_runs_t     w_commit_run;  // after this cycle's commits
  od_lp_set_t      w_commit;
  od_lp_set_t      w_setup_regs;
  od_lp_set_t      flush_state;   // loaded into the E1 and front-end copies by a flush from W
  od_lp_flagset_t  flush_flags;
  logic            clear_q;       // the cycle after an entry: architectural registers cleared

  // ------------------------------------------------------------------------------------------
  // E1: step the older instruction, then the younger one. An LP.SETUP (pipe 0) writes its loop
  // first and is then stepped with the new registers, as the reference model executes it.
  // The set-up checks take the E1 operands directly: each compare of a sum is one carry-save
  // row and one carry chain.
  // ------------------------------------------------------------------------------------------
  assign e1_run      = od_lp_run_init(e1_q, e1_f_q);
  assign e1_p1a_step = od_lp_run_step(e1_run, e1_pc_i[1][31:1]);
  assign e1_p1a_post = e1_valid_i[1] ? e1_p1a_step.run : e1_run;
  assign e1_p0_pre   = e1_older_i ? e1_p1a_post : e1_run;

  assign e1_setup_start  = e1_pc_i[0] + 32'd4;
  assign e1_setup_last   = e1_pc_i[0] + e1_setup_offset_i;
  assign e1_outer_active = (e1_p0_pre[1].ndec == 2'd0) ? !e1_p0_pre[1].eq0 : !e1_p0_pre[1].eq1;
  assign e1_start_cmp    = od_sum_cmp(e1_pc_i[0], 32'd4, {e1_q[1].start, 1'b0});
  assign e1_last_cmp     = od_sum_cmp(e1_pc_i[0], e1_setup_offset_i, {e1_q[1].last, 1'b0});
  assign e1_in_outer     = e1_start_cmp[0] && e1_last_cmp[1];
  assign e1_setup_bad_o  = e1_setup_i && ((e1_setup_count_i == '0) ||
                                          (e1_setup_offset_i < 32'd4) ||
                                          (!e1_setup_idx_i && e1_outer_active && !e1_in_outer));

  // The loop an LP.SETUP writes takes no step in its cycle: the LP.SETUP itself is never the
  // new last instruction (the offset is at least 4) and its younger partner is squashed by
  // its redirect. So its steps see that loop inactive, and the written registers (two adders
  // and the checks beside them) enter at the end, after the decisions.
  always_comb begin
    e1_p0_set = e1_p0_pre;
    if (e1_setup_i) begin
      e1_p0_set[e1_setup_idx_i].eq0  = 1'b1;
      e1_p0_set[e1_setup_idx_i].ndec = 2'd0;
    end
  end

  assign e1_p0_step  = od_lp_run_step(e1_p0_set, e1_pc_i[0][31:1]);
  assign e1_p0_post  = e1_valid_i[0] ? e1_p0_step.run : e1_p0_pre;
  assign e1_p1b_step = od_lp_run_step(e1_p0_post, e1_pc_i[1][31:1]);
  assign e1_p1b_post = e1_valid_i[1] ? e1_p1b_step.run : e1_p0_post;

  assign e1_post_older = e1_older_i ? e1_p1a_post : e1_p0_post;
  assign e1_post_both  = e1_older_i ? e1_p0_post : e1_p1b_post;

  // Decrements of each instruction's step, carried to W: the loops whose decrement count the
  // step raised.
  for (genvar i = 0; i < NUM_HWLOOPS; i++) begin : gen_e1_dec
    assign e1_dec_o[0][i] = e1_valid_i[0] && (e1_p0_step.run[i].ndec != e1_p0_set[i].ndec);
    assign e1_dec_o[1][i] = e1_valid_i[1] &&
                            (e1_older_i ? (e1_p1a_step.run[i].ndec != e1_run[i].ndec) :
                                          (e1_p1b_step.run[i].ndec != e1_p0_post[i].ndec));
  end

  assign e1_back_o[0]   = e1_valid_i[0] && e1_p0_step.back;
  assign e1_target_o[0] = {e1_p0_step.target, 1'b0};
  assign e1_back_o[1]   = e1_valid_i[1] && (e1_older_i ? e1_p1a_step.back : e1_p1b_step.back);
  assign e1_target_o[1] = {(e1_older_i ? e1_p1a_step.target : e1_p1b_step.target), 1'b0};

  // The younger instruction's effect is dropped when the older one squashes it; a legal
  // LP.SETUP that stays writes its loop last. An illegal one traps at W, whose flush reloads
  // this copy, so its cycle's decisions need not wait for the checks.
  always_comb begin
    od_lp_regs_t w;
    w.start = e1_setup_start[31:1];
    w.last  = e1_setup_last[31:1];
    w.count = e1_setup_count_i;
    e1_post = e1_kill_i[!e1_older_i] ? e1_post_older : e1_post_both;
    if (e1_setup_i && !e1_setup_bad_o && !(e1_older_i && e1_kill_i[0])) begin
      e1_post[e1_setup_idx_i] = od_lp_run_load(w);
    end
  end

  always_comb begin
    e1_d   = e1_q;
    e1_f_d = e1_f_q;
    if (e1_adv_i) begin
      e1_d   = od_lp_run_regs(e1_post);
      e1_f_d = od_lp_run_flags(e1_post);
    end
    if (flush_i) begin
      e1_d   = flush_state;
      e1_f_d = flush_flags;
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: commit in program order. Only pipe 0 holds LP.SETUP, LB control and CSR instructions.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    csr_hit_o   = 1'b1;
    csr_rdata_o = '0;
    unique case (csr_addr_i)
      CSR_LPSTART0: csr_rdata_o = {arch_q[0].start, 1'b0};
      CSR_LPEND0:   csr_rdata_o = {arch_q[0].last, 1'b0};
      CSR_LPCOUNT0: csr_rdata_o = arch_q[0].count;
      CSR_LPSTART1: csr_rdata_o = {arch_q[1].start, 1'b0};
      CSR_LPEND1:   csr_rdata_o = {arch_q[1].last, 1'b0};
      CSR_LPCOUNT1: csr_rdata_o = arch_q[1].count;
      CSR_LBCTL:    csr_rdata_o = lbctl_rdata;
      default:      csr_hit_o = 1'b0;
    endcase
  end

  assign w_run = od_lp_run_init(arch_q, arch_f_q);

  // The decrements of the committed instructions as decided in E1. An older pipe-1
  // instruction commits before an LP.SETUP in pipe 0, which writes its loop last; the loop it
  // writes took no step of its own. An injected instruction takes no loop step: it was not
  // stepped in E1 (e1_valid_i is 0 for it) and is not stepped here.
  logic [NUM_SLOTS-1:0] w_step;

  assign w_step = w_inject_i ? '0 : w_retire_i;

  always_comb begin
    w_dec_run = w_run;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      w_dec_run[i].ndec = 2'(w_step[0] && w_dec_i[0][i]) + 2'(w_step[1] && w_dec_i[1][i]);
    end
  end

  // A CSR write takes effect before the step of its own instruction, as in the reference model;
  // so does an interrupt return's load of the frame. Both instructions commit alone, and their
  // E1 step was made on the registers before the change, so they are stepped here.
  assign w_rewrite  = csr_we_i || (irq_restore_i && !irq_clear_i);
  assign w_pre_regs = od_lp_run_regs(w_run);

  always_comb begin
    od_lp_regs_t cw0;
    od_lp_regs_t cw1;
    cw0 = w_pre_regs[0];
    cw1 = w_pre_regs[1];
    w_csr_state = w_run;
    unique case (csr_addr_i)
      CSR_LPSTART0: w_csr_state[0].start = csr_wdata_i[31:1];
      CSR_LPEND0:   w_csr_state[0].last = csr_wdata_i[31:1];
      CSR_LPCOUNT0: begin
        cw0.count      = csr_wdata_i;
        w_csr_state[0] = od_lp_run_load(cw0);
      end
      CSR_LPSTART1: w_csr_state[1].start = csr_wdata_i[31:1];
      CSR_LPEND1:   w_csr_state[1].last = csr_wdata_i[31:1];
      CSR_LPCOUNT1: begin
        cw1.count      = csr_wdata_i;
        w_csr_state[1] = od_lp_run_load(cw1);
      end
      default: ;
    endcase
  end

  assign w_setup_regs = od_lp_setup(
      arch_q, w_setup_idx_i, w_pc_i[0], w_setup_offset_i, w_setup_count_i
  );

  always_comb begin
    w_p0_set = w_csr_state;
    if (!csr_we_i) begin
      w_p0_set = od_lp_run_init(irq_restore_data_i, od_lp_set_flags(irq_restore_data_i));
    end
  end

  assign w_p0_step = od_lp_run_step(w_p0_set, w_pc_i[0][31:1]);

  // A committed CSR write or return is applied and then stepped; an injected CSR write (alone
  // in the pipeline) is applied without the step.
  always_comb begin
    if (w_rewrite && w_step[0]) begin
      w_commit_run = w_p0_step.run;
    end else if (w_rewrite && w_retire_i[0]) begin
      w_commit_run = w_p0_set;
    end else begin
      w_commit_run = w_dec_run;
    end
    if (w_setup_i) begin
      w_commit_run[w_setup_idx_i] = od_lp_run_load(w_setup_regs[w_setup_idx_i]);
    end
  end
  assign w_commit     = od_lp_run_regs(w_commit_run);
  // Nothing is in W in the cycle after an entry (the entry flushed E2 and E1), so the clear
  // loses no commit.
  assign arch_d     = clear_q ? '0 : w_commit;
  assign arch_f_d   = clear_q ? od_lp_set_flags('0) : od_lp_run_flags(w_commit_run);
  // The refetch after pipe 0 follows its next pc, which holds the E1 back edge; only the step
  // made here after a CSR write can give another one.
  assign w_back_o   = w_rewrite && w_step[0] && w_p0_step.back;
  assign w_target_o = {w_p0_step.target, 1'b0};

  // LBCTL. The handler of an entry runs with LOCK clear from t + 1, after the frame captured
  // it; a return restores LOCK from the frame. NOFILL changes only by a CSR write. UNLOCK_ALL
  // reads 0: a write with it set clears every line's lock bit in its W cycle (as LB.UNLOCK), and
  // LOCK takes the write's bit 0 at the end of that cycle, so the lines executed after the
  // write's refetch lock by the new LOCK.
  assign lbctl_we = csr_we_i && (csr_addr_i == CSR_LBCTL);

  always_comb begin
    lbctl_lock_d = lbctl_lock_q;
    if (clear_q) begin
      lbctl_lock_d = 1'b0;
    end else if (irq_restore_i && !irq_clear_i) begin
      lbctl_lock_d = irq_restore_lbctl_i;
    end else if (w_lb_lock_i) begin
      lbctl_lock_d = 1'b1;
    end else if (w_lb_unlock_i) begin
      lbctl_lock_d = 1'b0;
    end else if (lbctl_we) begin
      lbctl_lock_d = csr_wdata_i[LbctlLock];
    end
  end

  assign lbctl_nofill_d = lbctl_we ? csr_wdata_i[LbctlNofill] : lbctl_nofill_q;

  always_comb begin
    lbctl_rdata = '0;
    lbctl_rdata[LbctlLock] = lbctl_lock_q;
    lbctl_rdata[LbctlNofill] = lbctl_nofill_q;
    lbctl_rdata[LbctlLockedLsb+:LbctlLockedW] = LbctlLockedW'(lb_locked_i);
  end

  // The handler of an entry or tail-chain is fetched and executed with both loops inactive,
  // one cycle before the architectural registers follow.
  assign flush_state       = irq_clear_i ? '0 : arch_d;
  assign flush_flags       = irq_clear_i ? od_lp_set_flags('0) : arch_f_d;
  assign restore_o         = flush_i ? flush_state : e1_d;
  assign arch_o            = arch_q;
  assign lb_lock_on_fill_o = lbctl_lock_q;
  assign lb_unlock_all_o   = w_lb_unlock_i || (lbctl_we && csr_wdata_i[LbctlUnlockAll]);
  assign lb_nofill_o       = lbctl_nofill_q;

  // ------------------------------------------------------------------------------------------
  // Registers: counts and the LBCTL bits are control state; start and end are datapath, written
  // with the counts and meaningful only while the count is non-zero.
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arch_q   <= '0;
      arch_f_q <= od_lp_set_flags('0);
      e1_q     <= '0;
      e1_f_q   <= od_lp_set_flags('0);
      lbctl_lock_q   <= 1'b0;
      lbctl_nofill_q <= 1'b0;
      clear_q  <= 1'b0;
    end else begin
      arch_q   <= arch_d;
      arch_f_q <= arch_f_d;
      e1_q     <= e1_d;
      e1_f_q   <= e1_f_d;
      lbctl_lock_q   <= lbctl_lock_d;
      lbctl_nofill_q <= lbctl_nofill_d;
      clear_q <= irq_clear_i;
    end
  end

  // Bit 0 of instruction addresses and of the start and end CSRs is always zero.
  logic unused_bits;
  assign unused_bits = ^{e1_pc_i[0][0], e1_pc_i[1][0], w_pc_i[0][0], w_pc_i[1][0], csr_wdata_i[0]};
  // The hit flags of the steps, and the back edges of pipe 1 at W, are not outputs here.
  logic unused_steps;
  assign unused_steps = ^{e1_p1a_step.hit, e1_p0_step.hit, e1_p1b_step.hit,
                          e1_setup_start[0], e1_setup_last[0], e1_start_cmp[1], e1_last_cmp[0],
                          w_p0_step.hit, w_pc_i[1], w_older_i};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((LockCntW < 1) || (LockCntW > LbctlLockedW)) begin : gen_cfg_check
    $fatal(1, "od_hwloop: the locked-line count must fit LBCTL.LOCKED (1 to 8 bits)");
  end

`ifdef OD_ASSERT_ON
  // Only pipe 0 retires loop-control and CSR instructions, and at most one kind per cycle.
  a_w_ctrl_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {w_setup_i, w_lb_lock_i, w_lb_unlock_i, csr_we_i}
  )));
  // An instruction that changes the loop registers at W commits alone, and only an instruction
  // that its E1 step decremented carries a decrement.
  a_w_rewrite_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(w_rewrite && w_retire_i[0]) || !w_retire_i[1]));
  a_w_setup_retires :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_setup_i || w_retire_i[0]));
  // A loop CSR write takes effect exactly when its instruction retires, injected or not.
  a_w_csr_retires :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!csr_we_i || w_retire_i[0]));
  // An injected instruction is alone in the pipeline (in either pipe): nothing retires with it.
  a_w_inject_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!w_inject_i || (w_retire_i != '1)));
  // LBCTL: NOFILL changes only by a committed CSR write of LBCTL; an entry's clear and a return
  // leave it as it is.
  a_nofill_by_csr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((lbctl_nofill_d == lbctl_nofill_q) || lbctl_we));
  a_e1_setup_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e1_setup_i || e1_valid_i[0]));
  // Entry, tail-chain and return come with the flush from W; the cycle after an entry or a
  // tail-chain has nothing in W and no flush, so the delayed clear loses no update.
  a_clear_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_clear_i || flush_i));
  a_restore_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!irq_restore_i || flush_i));
  // The registered flags match the counts they stand for.
  a_e1_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (e1_f_q == od_lp_set_flags(e1_q)));
  a_arch_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (arch_f_q == od_lp_set_flags(arch_q)));
  // A legal LP.SETUP that is older in E1 squashes its partner (its redirect), and retires
  // without a younger partner at W.
  a_e1_setup_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(e1_setup_i && !e1_setup_bad_o && !e1_older_i && e1_valid_i[1]) || e1_kill_i[1]));
  a_w_setup_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(w_setup_i && !w_older_i) || !w_retire_i[1]));
  // Nothing commits in the cycle after an entry; a flush then is only the re-vector of that
  // entry (late arrival), which clears the loops again.
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!clear_q || !(w_retire_i[0] || w_retire_i[1] || (flush_i && !irq_clear_i) ||
                     irq_restore_i)));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): a set-up error, a back edge
  // at commit, a loop CSR written, the loops cleared by an entry and restored by a return,
  // both loops active, both active with one shared last instruction.
  c_setup_bad :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (e1_setup_bad_o));
  c_w_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (w_back_o));
  c_csr_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (csr_we_i && csr_hit_o));
  c_irq_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (irq_clear_i));
  c_irq_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (irq_restore_i));
  c_nested :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((arch_o[0].count != '0) && (arch_o[1].count != '0)));
  c_shared_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((arch_o[0].count != '0) && (arch_o[1].count != '0) && (arch_o[0].last == arch_o[1].last)));
`endif

endmodule
