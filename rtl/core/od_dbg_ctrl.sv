// od_dbg_ctrl: run control of the core for the debug unit: halt, resume, single step,
// breakpoints at D, and the register port (GPRs and the resume pc) while halted.
//
// D gating: d_block_o stops all issue, d_single_o lets only slot 0 issue. A halt request, or
// a breakpoint on the pc of the D instruction in slot 0 (a breakpoint on slot 1 first lets
// slot 0 issue alone), blocks issue; once E1, E2, W, the store buffer and the posted AXI
// writes are empty and the align unit presents an instruction, the core is halted with
// halted_pc_o its pc (the halted pc). Interrupts are masked (irq_mask_o) from the halt
// request or breakpoint until the resume, and during a step. Resume and step (one-cycle
// pulses while halted) redirect the front end to the halted pc in the next cycle (redirect_o:
// nothing issues in that cycle); a step then lets exactly one instruction issue from slot 0
// and halts again with cause step once it has left W (a trap halts at the handler). After a
// resume the breakpoint check skips the first instruction issued, so the instruction a
// breakpoint halted before can execute. Register port: one-cycle acknowledge while halted;
// GPR reads through a dedicated register-file read port (gpr_raddr_o, gpr_rdata_i), GPR
// writes through a dedicated write port at the end of the acknowledge cycle; SPACE_PC reads
// and writes the halted pc; other spaces are refused (reg_err_o).
module od_dbg_ctrl
  import od_pkg::*;
  import od_debug_pkg::*;
#(
  parameter int unsigned NumBp = 4
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // debug unit run control
  input  logic                 halt_req_i,
  input  logic                 resume_req_i,
  input  logic                 step_req_i,
  output logic                 halted_o,
  output logic [31:0]          halted_pc_o,
  output od_dbg_cause_e        halt_cause_o,
  output logic [DBG_IDX_W-1:0] halt_index_o,
  input  logic [31:0]          bp_addr_i [NumBp],
  input  logic [NumBp-1:0]     bp_en_i,
  // D stage
  input  logic                 d_valid_i [NUM_SLOTS],
  input  logic [31:0]          d_pc_i [NUM_SLOTS],
  input  logic [1:0]           issue_count_i,
  output logic                 d_block_o,
  output logic                 d_single_o,
  // pipeline empty: E1, E2, W, store buffer, posted writes; no redirect this cycle
  input  logic                 idle_i,
  output logic                 irq_mask_o,
  output logic                 redirect_o,
  output logic [31:0]          redirect_pc_o,
  // register port
  input  logic                 reg_req_i,
  input  logic                 reg_we_i,
  input  od_dbg_space_e        reg_space_i,
  input  logic [11:0]          reg_addr_i,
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
    ST_RUN,
    ST_DRAIN,
    ST_HALTED,
    ST_REDIR,
    ST_STEP
  } state_e;

  state_e state_q, state_d;
  od_dbg_cause_e cause_q, cause_d;
  logic [DBG_IDX_W-1:0] index_q, index_d;
  logic [31:0] pc_q, pc_d;
  logic step_q, step_d;  // the redirect starts a step
  logic skip_q, skip_d;  // skip the breakpoint check once after a resume
  logic                 bp_hit [NUM_SLOTS];
  logic [DBG_IDX_W-1:0] bp_idx [NUM_SLOTS];
  logic                 reg_gpr;
  logic                 reg_pc;

  // Breakpoint match on the two D instructions; the lowest breakpoint number reports.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_bp
    always_comb begin
      bp_hit[s] = 1'b0;
      bp_idx[s] = '0;
      for (int k = NumBp - 1; k >= 0; k--) begin
        if (bp_en_i[k] && d_valid_i[s] && (bp_addr_i[k] == d_pc_i[s])) begin
          bp_hit[s] = 1'b1;
          bp_idx[s] = DBG_IDX_W'(k);
        end
      end
    end
  end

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
      ST_RUN: begin
        if (bp_hit[0] && !skip_q) begin
          d_block_o = 1'b1;
          state_d = ST_DRAIN;
          cause_d = CAUSE_BP;
          index_d = bp_idx[0];
        end else if (halt_req_i) begin
          d_block_o = 1'b1;
          state_d = ST_DRAIN;
          cause_d = CAUSE_REQ;
          index_d = '0;
        end else begin
          d_single_o = bp_hit[1];
          if (issue_count_i != 2'd0) skip_d = 1'b0;
        end
      end
      ST_DRAIN: begin
        d_block_o = 1'b1;
        if (idle_i && d_valid_i[0]) begin
          state_d = ST_HALTED;
          pc_d = d_pc_i[0];
        end
      end
      ST_HALTED: begin
        d_block_o = 1'b1;
        if (resume_req_i || step_req_i) begin
          state_d = ST_REDIR;
          step_d = step_req_i;
        end else if (reg_req_i && reg_we_i && reg_pc) begin
          pc_d = {reg_wdata_i[31:1], 1'b0};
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
        if (issue_count_i != 2'd0) begin
          state_d = ST_DRAIN;
          cause_d = CAUSE_STEP;
          index_d = '0;
        end
      end
      default: state_d = ST_RUN;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_RUN;
      cause_q <= CAUSE_NONE;
      index_q <= '0;
      pc_q <= '0;
      step_q <= 1'b0;
      skip_q <= 1'b0;
    end else begin
      state_q <= state_d;
      cause_q <= cause_d;
      index_q <= index_d;
      pc_q <= pc_d;
      step_q <= step_d;
      skip_q <= skip_d;
    end
  end

  assign halted_o = (state_q == ST_HALTED);
  assign halted_pc_o = pc_q;
  assign halt_cause_o = cause_q;
  assign halt_index_o = index_q;
  assign irq_mask_o = (state_q != ST_RUN) || halt_req_i;
  assign redirect_pc_o = pc_q;

  // Register port: GPRs and the resume pc, while halted.
  assign reg_gpr = (reg_space_i == SPACE_GPR) && (reg_addr_i < 12'd32);
  assign reg_pc = (reg_space_i == SPACE_PC);
  assign reg_ack_o = reg_req_i && halted_o;
  assign reg_err_o = !(reg_gpr || reg_pc);
  assign gpr_raddr_o = reg_addr_i[4:0];
  assign reg_rdata_o = reg_pc ? pc_q : gpr_rdata_i;
  assign gpr_we_o = reg_req_i && halted_o && reg_we_i && reg_gpr;
  assign gpr_waddr_o = reg_addr_i[4:0];
  assign gpr_wdata_o = reg_wdata_i;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
  if (NumBp < 1 || NumBp > DBG_MAX_BP) begin : gen_bp_check
    $fatal(1, "od_dbg_ctrl: NumBp must be 1..4");
  end

`ifdef OD_ASSERT_ON
  /* verilator lint_off SYNCASYNCNET */
  // Nothing issues while blocked, and at most slot 0 in single mode.
  a_block_no_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!d_block_o || (issue_count_i == 2'd0)));
  a_single_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!d_single_o || (issue_count_i <= 2'd1)));
  // Resume and step come only while halted.
  a_resume_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(resume_req_i || step_req_i) || halted_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
