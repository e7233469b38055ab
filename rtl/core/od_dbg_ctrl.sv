// od_dbg_ctrl: run control of the core for the debug unit: halt, resume, single step,
// breakpoints and the EBREAK halt at D, the watchpoint halt from W, the GPR port and the
// injection of one instruction into D while halted.
//
// D gating: d_block_o stops all issue, d_single_o lets only slot 0 issue. A halt request, a
// breakpoint or (with ebreak_halt_i) an EBREAK on the D instruction in slot 0 (in slot 1: slot 0
// first issues alone) or a watched access retiring in W (wp_hit_i) blocks issue; once E1, E2,
// W, the store buffer and the posted AXI writes are empty and no redirect is in flight, the
// core is halted (halted_pc_o: the D pc, or with D empty the tracked pc fetched next). A
// redirect while draining for a breakpoint or EBREAK cancels that halt (a wrong path). Reset:
// issue is blocked for 3 cycles, then halt_on_reset_i halts the core with cause reset.
// Interrupts are masked (irq_mask_o) from the halt request or hit until the resume, and
// during a step. Resume and step (pulses while halted) redirect the front end to the halted
// pc in the next cycle and set fetch_en_o; a step lets one instruction issue from slot 0 (a
// CUT_PRED instruction and the wrong path behind it do not count), then halts with cause
// step. Register port: GPRs and SPACE_PC acknowledge in the request cycle; every other space
// injects one instruction (inj_*_o) and acknowledges once the pipeline is idle again, with
// the W integer write captured (rf_mask_o) as its read data, or its exception (exc_i; no trap
// is taken) as {1, code} with reg_err_o. count_stop_o (a flop): the core was halted in the
// cycle whose events the event counters see now, which then count nothing.
module od_dbg_ctrl
  import od_pkg::*;
  import od_debug_pkg::*;
#(
  parameter int unsigned NumBp = 4,
  parameter int unsigned NumWp = 2
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // debug unit run control
  input  logic                 halt_req_i,
  input  logic                 resume_req_i,
  input  logic                 step_req_i,
  input  logic                 halt_on_reset_i,
  input  logic                 ebreak_halt_i,
  output logic                 halted_o,
  output logic                 halt_pend_o,    // a halt request waits for the pipeline (flops)
  output logic [31:0]          halted_pc_o,
  output od_dbg_cause_e        halt_cause_o,
  output logic [DBG_IDX_W-1:0] halt_index_o,
  input  logic [31:0]          bp_addr_i [NumBp],
  input  logic [NumBp-1:0]     bp_en_i,
  output logic                 fetch_en_o,     // a resume or step has started fetch
  input  logic [31:0]          boot_addr_i,
  // D stage
  input  od_fetch_instr_t      d_instr_i [NUM_SLOTS],
  input  logic [1:0]           issue_count_i,
  input  logic                 d_squash_i,     // D holds squashed instructions this cycle
  output logic                 d_block_o,
  output logic                 d_single_o,
  // instruction injected into D slot 0 (slot 1 empty) while halted
  output logic                 inj_valid_o,
  output od_fetch_instr_t      inj_instr_o,
  output logic                 inj_rs1_en_o,   // its rs1 operand is inj_rs1_o
  output logic [31:0]          inj_rs1_o,
  output logic                 exec_o,         // an injected instruction is in the pipeline
  output logic                 count_stop_o,   // halted in the events' cycle (registered)
  // pipeline: empty (E1, E2, W, store buffer, posted writes; no redirect), redirect, W
  input  logic                 idle_i,
  input  logic                 idle_regs_i,    // the part of idle_i formed from flops only
  input  od_redirect_t         redirect_i,
  input  logic [NUM_SLOTS-1:0] retire_i,
  input  logic                 exc_i,          // the injected instruction raises an exception
  input  od_exc_cause_e        exc_cause_i,
  input  logic [NumWp-1:0]     wp_hit_i,       // a watched access retires in W
  output logic                 watch_en_o,
  input  logic                 rf_we_i [NUM_SLOTS],
  input  logic [31:0]          rf_wdata_i [NUM_SLOTS],
  output logic                 rf_mask_o,      // drop the W integer writes of pipes 0 and 1
  output logic                 irq_mask_o,
  output logic                 redirect_o,
  output logic [31:0]          redirect_pc_o,
  // register port
  input  logic                 reg_req_i,
  input  logic                 reg_we_i,
  input  od_dbg_space_e        reg_space_i,
  input  logic [11:0]          reg_addr_i,
  input  logic [31:0]          reg_instr_i,
  input  logic [31:0]          reg_wdata_i,
  output logic [31:0]          reg_rdata_o,
  output logic                 reg_ack_o,
  output logic                 reg_err_o,
  output logic [4:0]           gpr_raddr_o,
  input  logic [31:0]          gpr_rdata_i,
  output logic                 gpr_we_o,
  output logic [4:0]           gpr_waddr_o,
  output logic [31:0]          gpr_wdata_o
);

  typedef enum logic [2:0] {
    ST_BOOT,
    ST_RUN,
    ST_DRAIN,
    ST_HALTED,
    ST_REDIR,
    ST_STEP,
    ST_EXEC,
    ST_EXEC_WAIT
  } state_e;

  localparam logic [6:0] OpSystem = 7'b1110011;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpCustom0 = 7'b0001011;
  localparam logic [6:0] OpCustom3 = 7'b1111011;
  localparam logic [4:0] RegX1 = 5'd1;  // field value of the injected GPR operand or result
  localparam int unsigned BootCycles = 3;  // od_sync latency of halt_on_reset_i, plus one

  state_e               state_q;
  state_e               state_d;
  od_dbg_cause_e        cause_q;
  od_dbg_cause_e        cause_d;
  logic [DBG_IDX_W-1:0] index_q;
  logic [DBG_IDX_W-1:0] index_d;
  logic [31:0]          pc_q;
  logic [31:0]          pc_d;
  logic                 step_q;  // the redirect starts a step
  logic                 step_d;
  logic                 skip_q;  // skip the breakpoint check once after a resume
  logic                 skip_d;
  logic [1:0]           boot_q;
  logic                 fetch_en_q;
  logic                 bp_hit [NUM_SLOTS];
  logic [DBG_IDX_W-1:0] bp_idx [NUM_SLOTS];
  logic                 ebreak [NUM_SLOTS];
  logic                 wp_any;
  logic [DBG_IDX_W-1:0] wp_idx;
  logic                 reg_gpr;
  logic                 reg_pc;
  logic                 reg_inj;
  logic                 halt_now;
  logic                 exec_done;
  logic                 retired_q;
  logic                 cap_valid_q;
  logic [31:0]          cap_q;
  logic                 exc_q;        // the injected instruction raised an exception
  od_exc_cause_e        exc_cause_q;
  logic                 count_stop_q;

  // ------------------------------------------------------------------------------------------
  // D checks: breakpoints (lowest number reports) and EBREAK, never on squashed instructions
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_bp
    logic d_live;
    assign d_live = d_instr_i[s].valid && !d_squash_i;

    always_comb begin
      bp_hit[s] = 1'b0;
      bp_idx[s] = '0;
      for (int k = NumBp - 1; k >= 0; k--) begin
        if (bp_en_i[k] && d_live && (bp_addr_i[k] == d_instr_i[s].pc)) begin
          bp_hit[s] = 1'b1;
          bp_idx[s] = DBG_IDX_W'(k);
        end
      end
    end

    assign ebreak[s] = ebreak_halt_i && d_live && !d_instr_i[s].fetch_fault &&
                       (d_instr_i[s].compressed ? (d_instr_i[s].instr[15:0] == 16'h9002) :
                                                  (d_instr_i[s].instr == 32'h0010_0073));
  end

  always_comb begin
    wp_idx = '0;
    for (int k = NumWp - 1; k >= 0; k--) begin
      if (wp_hit_i[k]) wp_idx = DBG_IDX_W'(k);
    end
  end
  assign wp_any = (wp_hit_i != '0);

  logic unused_redirect;
  assign unused_redirect = ^{redirect_i.no_pred, redirect_i.fence_i};

  // ------------------------------------------------------------------------------------------
  // Next pc of an idle pipeline: the last redirect's target, else the predicted next pc of the
  // last instruction issued; the boot address before either. A cut instruction (cut of
  // od_fetch_instr_t) always ends in a redirect (E1 to its own pc, or the hardware-loop set-up
  // exception at W) and the front end continues at the mark's target, which D does not
  // present: from its issue to the next redirect every instruction D presents is on a wrong
  // path, its issue does not update the tracked pc, and the pipeline is never idle.
  // ------------------------------------------------------------------------------------------
  logic        next_known_q;
  logic [31:0] next_pc_q;
  logic [31:0] next_pc;
  logic [31:0] slot_next_pc [NUM_SLOTS];
  logic [31:0] issue_next_pc;
  logic        cut_issue;   // a cut instruction issues
  logic        cut_wait_q;  // a cut instruction issued; its redirect has not come
  logic        track_issue; // an issue that updates the tracked pc
  logic        real_issue;  // an issue that executes an instruction

  // Each slot's predicted next pc is formed from D's instruction alone; the issue count, which
  // is late, only selects between them.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_next_pc
    assign slot_next_pc[s] = d_instr_i[s].pred_taken ? d_instr_i[s].pred_target :
                             (d_instr_i[s].pc + (d_instr_i[s].compressed ? 32'd2 : 32'd4));
  end
  assign issue_next_pc = (issue_count_i == 2'd2) ? slot_next_pc[1] : slot_next_pc[0];
  assign cut_issue = !exec_o && (((issue_count_i != 2'd0) && (d_instr_i[0].cut != CUT_NONE)) ||
                                 ((issue_count_i == 2'd2) && (d_instr_i[1].cut != CUT_NONE)));
  assign track_issue = (issue_count_i != 2'd0) && !exec_o && !cut_wait_q;
  // An issue that executes an instruction: not a CUT_PRED one (E1 refetches it from its own
  // pc) nor one on the wrong path behind a cut one. A CUT_LOOP instruction executes: it
  // raises the hardware-loop set-up exception. A step and the breakpoint skip after a resume
  // end with it.
  assign real_issue = (issue_count_i != 2'd0) && !cut_wait_q && (d_instr_i[0].cut != CUT_PRED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_known_q <= 1'b0;
      cut_wait_q <= 1'b0;
    end else begin
      if (redirect_i.valid || track_issue) next_known_q <= 1'b1;
      if (redirect_i.valid) begin
        cut_wait_q <= 1'b0;
      end else if (cut_issue) begin
        cut_wait_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (redirect_i.valid) begin
      next_pc_q <= redirect_i.pc;
    end else if (track_issue) begin
      next_pc_q <= issue_next_pc;
    end
  end

  assign next_pc = !next_known_q ? boot_addr_i :
                   (d_instr_i[0].valid ? d_instr_i[0].pc : next_pc_q);
  // Halt: the pipeline is idle and D holds no squashed instruction.
  assign halt_now = idle_i && !d_squash_i && !redirect_i.valid;

  // ------------------------------------------------------------------------------------------
  // Run-control state
  // ------------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    cause_d = cause_q;
    index_d = index_q;
    pc_d = pc_q;
    step_d = step_q;
    skip_d = skip_q;
    d_block_o = 1'b0;
    d_single_o = 1'b0;
    redirect_o = 1'b0;
    unique case (state_q)
      ST_BOOT: begin
        d_block_o = 1'b1;
        if (boot_q == 2'(BootCycles - 1)) begin
          if (halt_on_reset_i) begin
            state_d = ST_DRAIN;
            cause_d = CAUSE_RESET;
            index_d = '0;
          end else begin
            state_d = ST_RUN;
          end
        end
      end
      ST_RUN: begin
        if (wp_any) begin
          d_block_o = 1'b1;
          state_d = ST_DRAIN;
          cause_d = CAUSE_WP;
          index_d = wp_idx;
        end else if (bp_hit[0] && !skip_q) begin
          // A redirect in this cycle (late: not in d_block_o) squashes the instruction; the
          // check repeats on what D holds after it.
          d_block_o = 1'b1;
          if (!redirect_i.valid) begin
            state_d = ST_DRAIN;
            cause_d = CAUSE_BP;
            index_d = bp_idx[0];
          end
        end else if (ebreak[0]) begin
          d_block_o = 1'b1;
          if (!redirect_i.valid) begin
            state_d = ST_DRAIN;
            cause_d = CAUSE_EBREAK;
            index_d = '0;
          end
        end else if (halt_req_i) begin
          d_block_o = 1'b1;
          state_d = ST_DRAIN;
          cause_d = CAUSE_REQ;
          index_d = '0;
        end else begin
          d_single_o = bp_hit[1] || ebreak[1];
          if (real_issue) skip_d = 1'b0;
        end
      end
      ST_DRAIN: begin
        d_block_o = 1'b1;
        if (wp_any) begin
          cause_d = CAUSE_WP;
          index_d = wp_idx;
        end else if (redirect_i.valid && ((cause_q == CAUSE_BP) || (cause_q == CAUSE_EBREAK))) begin
          // the instruction was on a wrong path, or an older instruction trapped
          state_d = ST_RUN;
          cause_d = CAUSE_NONE;
          index_d = '0;
        end else if (halt_now) begin
          state_d = ST_HALTED;
          pc_d = next_pc;
        end
      end
      ST_HALTED: begin
        d_block_o = 1'b1;
        if (resume_req_i || step_req_i) begin
          state_d = ST_REDIR;
          step_d = step_req_i;
        end else if (reg_req_i && reg_we_i && reg_pc) begin
          pc_d = {reg_wdata_i[31:1], 1'b0};
        end else if (reg_req_i && reg_inj) begin
          state_d = ST_EXEC;
        end
      end
      ST_REDIR: begin
        d_block_o = 1'b1;
        redirect_o = 1'b1;
        if (step_q) begin
          state_d = ST_STEP;
        end else begin
          state_d = ST_RUN;
          skip_d = 1'b1;
          cause_d = CAUSE_NONE;
          index_d = '0;
        end
      end
      ST_STEP: begin
        d_single_o = 1'b1;
        if (wp_any) begin
          d_block_o = 1'b1;
          state_d = ST_DRAIN;
          cause_d = CAUSE_WP;
          index_d = wp_idx;
        end else if (real_issue) begin
          state_d = ST_DRAIN;
          cause_d = CAUSE_STEP;
          index_d = '0;
        end
      end
      ST_EXEC: begin
        // the injected instruction in D slot 0 until it issues
        d_single_o = 1'b1;
        if (issue_count_i != 2'd0) state_d = ST_EXEC_WAIT;
      end
      ST_EXEC_WAIT: begin
        d_block_o = 1'b1;
        if (exec_done) state_d = ST_HALTED;
      end
      default: state_d = ST_RUN;
    endcase
  end

  // The injected instruction has left: from flops only (no redirect term, which is late: the
  // acknowledge and its data go to the debug unit's registers). Interrupts are masked, so
  // every flush or redirect of the cycle comes from a valid E1 or W instruction, and D is
  // squashed in the cycle after it.
  assign exec_done = (state_q == ST_EXEC_WAIT) && idle_regs_i && !d_squash_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_BOOT;
      cause_q <= CAUSE_NONE;
      index_q <= '0;
      pc_q <= '0;
      step_q <= 1'b0;
      skip_q <= 1'b0;
      boot_q <= '0;
      fetch_en_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cause_q <= cause_d;
      index_q <= index_d;
      pc_q <= pc_d;
      step_q <= step_d;
      skip_q <= skip_d;
      if (state_q == ST_BOOT) boot_q <= boot_q + 1'b1;
      if (state_q == ST_REDIR) fetch_en_q <= 1'b1;
    end
  end

  // The injected instruction is in the pipeline; the core stays halted for the debug unit.
  assign exec_o = (state_q == ST_EXEC) || (state_q == ST_EXEC_WAIT);
  assign halted_o = (state_q == ST_HALTED) || exec_o;
  assign halted_pc_o = pc_q;
  assign halt_cause_o = cause_q;
  assign halt_index_o = index_q;
  assign irq_mask_o = (state_q != ST_RUN) || halt_req_i;
  // A halt request (not a step, breakpoint or watchpoint) is pending: an external load that has
  // not left is taken out of W so that the halt does not wait for it.
  assign halt_pend_o = ((state_q == ST_RUN) && halt_req_i) ||
                       ((state_q == ST_DRAIN) && (cause_q == CAUSE_REQ));
  assign redirect_pc_o = pc_q;
  assign fetch_en_o = fetch_en_q || (state_q == ST_REDIR);
  assign watch_en_o = !exec_o;

  // ------------------------------------------------------------------------------------------
  // Instruction injection: the instruction of a register space, or the program buffer
  // ------------------------------------------------------------------------------------------
  logic [31:0] inj_word;
  logic        inj_ok;

  always_comb begin
    inj_word = '0;
    inj_ok = 1'b1;
    unique case (reg_space_i)
      SPACE_FPR: begin
        // FMV.W.X fk, x1 / FMV.X.W x1, fk
        inj_word = reg_we_i ? {7'b1111000, 5'd0, RegX1, 3'b000, reg_addr_i[4:0], OpFp} :
                              {7'b1110000, 5'd0, reg_addr_i[4:0], 3'b000, RegX1, OpFp};
      end
      SPACE_CSR: begin
        // CSRRW x0, a, x1 / CSRRS x1, a, x0
        inj_word = reg_we_i ? {reg_addr_i, RegX1, 3'b001, 5'd0, OpSystem} :
                              {reg_addr_i, 5'd0, 3'b010, RegX1, OpSystem};
      end
      SPACE_ACC_LO: begin
        // ACC.WLO ak, x1 / ACC.EXT x1, ak with shift 0
        inj_word = reg_we_i ?
            {4'd0, 3'd1, 5'd0, RegX1, 3'b010, 3'd0, reg_addr_i[1:0], OpCustom0} :
            {4'd0, 3'd0, 3'd0, reg_addr_i[1:0], 5'd0, 3'b011, RegX1, OpCustom0};
      end
      SPACE_ACC_HI: begin
        // ACC.WHI ak, x1 / ACC.EXT x1, ak with shift 8 (the guard bits in [31:24])
        inj_word = reg_we_i ?
            {4'd0, 3'd2, 5'd0, RegX1, 3'b010, 3'd0, reg_addr_i[1:0], OpCustom0} :
            {4'd0, 3'd0, 3'd0, reg_addr_i[1:0], 5'd8, 3'b011, RegX1, OpCustom0};
      end
      SPACE_PTR, SPACE_MOD, SPACE_BASE, SPACE_LEN, SPACE_PMODE: begin
        // PSET/MSET/BSET/LSET/PMODE pk, x1 (sub 0..4); PGET x1, pk, field (sub 5, the field
        // in rs2: 0 p, 1 m, 2 b, 3 l, 4 mode, in the order of the spaces)
        inj_word = reg_we_i ?
            {4'd0, 3'(reg_space_i - SPACE_PTR), 5'd0, RegX1, 3'b101, 2'd0, reg_addr_i[2:0],
             OpCustom3} :
            {4'd0, 3'd5, 5'(reg_space_i - SPACE_PTR), 2'd0, reg_addr_i[2:0], 3'b101, RegX1,
             OpCustom3};
      end
      SPACE_PROG: begin
        inj_word = reg_instr_i;
      end
      default: begin
        inj_ok = 1'b0;
      end
    endcase
  end

  always_comb begin
    inj_instr_o = '0;
    inj_instr_o.valid = 1'b1;
    inj_instr_o.pc = pc_q;
    inj_instr_o.compressed = (inj_word[1:0] != 2'b11);
    inj_instr_o.instr = inj_instr_o.compressed ? {16'h0, inj_word[15:0]} : inj_word;
    inj_instr_o.cut = CUT_NONE;
  end

  assign inj_valid_o = (state_q == ST_EXEC);
  assign inj_rs1_en_o = reg_we_i;
  assign inj_rs1_o = reg_wdata_i;

  // Outcome: retired, and the integer register written at W (pipe 0 or 1; the only
  // instruction in the pipeline), which the register file does not take.
  assign rf_mask_o = exec_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired_q <= 1'b0;
      cap_valid_q <= 1'b0;
      exc_q <= 1'b0;
    end else if (state_q == ST_HALTED) begin
      retired_q <= 1'b0;
      cap_valid_q <= 1'b0;
      exc_q <= 1'b0;
    end else if (exec_o) begin
      if (retire_i != '0) retired_q <= 1'b1;
      if (rf_we_i[0] || rf_we_i[1]) cap_valid_q <= 1'b1;
      if (exc_i) exc_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exec_o && (rf_we_i[0] || rf_we_i[1])) begin
      cap_q <= rf_we_i[1] ? rf_wdata_i[1] : rf_wdata_i[0];
    end
    if (exec_o && exc_i) begin
      exc_cause_q <= exc_cause_i;
    end
  end

  // Event counters: the events of cycle t reach them in t + 1 (od_pipe_ctrl registers them),
  // so the halted state of t is registered beside them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_stop_q <= 1'b0;
    end else begin
      count_stop_q <= halted_o;
    end
  end

  assign count_stop_o = count_stop_q;

  // ------------------------------------------------------------------------------------------
  // Register port
  // ------------------------------------------------------------------------------------------
  logic [31:0] inj_rdata;
  logic [31:0] inj_fail;

  assign reg_gpr = (reg_space_i == SPACE_GPR) && (reg_addr_i < 12'd32);
  assign reg_pc = (reg_space_i == SPACE_PC);
  assign reg_inj = !reg_gpr && !reg_pc && inj_ok;
  // An instruction that wrote no integer register answers the debugger's data unchanged.
  assign inj_rdata = !cap_valid_q ? reg_wdata_i :
                     ((reg_space_i == SPACE_ACC_HI) ? {24'h0, cap_q[31:24]} : cap_q);
  // A failed injection answers {1, code} for an exception; a refusal answers 0.
  assign inj_fail = exc_q ? {1'b1, 26'h0, exc_cause_q} : 32'h0;

  assign reg_ack_o = reg_req_i && (((state_q == ST_HALTED) && !reg_inj) || exec_done);
  assign reg_err_o = exec_done ? !retired_q : !(reg_gpr || reg_pc);
  assign gpr_raddr_o = reg_addr_i[4:0];
  assign reg_rdata_o = exec_done ? (retired_q ? inj_rdata : inj_fail) :
                       (reg_pc ? pc_q : (reg_gpr ? gpr_rdata_i : 32'h0));
  assign gpr_we_o = reg_req_i && (state_q == ST_HALTED) && reg_we_i && reg_gpr;
  assign gpr_waddr_o = reg_addr_i[4:0];
  assign gpr_wdata_o = reg_wdata_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  if (NumBp < 1 || NumBp > DBG_MAX_BP) begin : gen_bp_check
    $fatal(1, "od_dbg_ctrl: NumBp must be 1..4");
  end
  if (NumWp < 1 || NumWp > DBG_MAX_WP) begin : gen_wp_check
    $fatal(1, "od_dbg_ctrl: NumWp must be 1..4");
  end

`ifdef OD_ASSERT_ON
  /* verilator lint_off SYNCASYNCNET */
  // Nothing issues while blocked, and at most slot 0 in single mode.
  a_block_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!d_block_o || (issue_count_i == 2'd0)));
  a_single_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!d_single_o || (issue_count_i <= 2'd1)));
  // Resume and step come only while halted, never while an instruction is injected.
  a_resume_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(resume_req_i || step_req_i) || (state_q == ST_HALTED)));
  // The tracked next pc is the pc of every live instruction D presents: the halted pc of an
  // empty D is the one D would present.
  // An instruction D presents after a cut one, before its redirect, is on a wrong path.
  a_next_pc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(d_instr_i[0].valid && !d_squash_i && next_known_q && !exec_o && !cut_wait_q) ||
     (d_instr_i[0].pc == next_pc_q)));
  // A cut instruction ends in a redirect: the pipeline is not idle (nor the core halted)
  // before it comes.
  a_cut_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!cut_wait_q || (!idle_i && (state_q != ST_HALTED))));
  // An injected instruction either retires or raises an exception.
  a_exc_no_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!exec_done || (retired_q != exc_q)));
  // Watched accesses retire only while the core runs or drains, not while halted.
  a_wp_not_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(wp_any && halted_o)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
