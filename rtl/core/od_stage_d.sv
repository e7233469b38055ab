// od_stage_d: D stage of the back end and the E1 pipeline registers.
//
// Two decoders (gated by the debug run control, which may also replace D slot 0 by an injected
// instruction whose rs1 operand it can override), the integer register file (four read ports
// for the two pipes, one for the debugger; write-through from W) and the FP register file,
// od_issue (pairing, scoreboard, store-buffer space), which returns issue_count_o (0..2) to
// the align unit in the same cycle, and the E1 registers of both pipes. D also forms, per
// slot, the sequential pc, the taken target pc + imm and whether the prediction matches each
// outcome, so that E1 resolves a branch with no adder or 32-bit compare on its pc.
//
// Latency: the E1 registers load what D issues at the end of the cycle unless E1 stalls; an
// E1 redirect of the same cycle clears their valid bits, a W flush empties them. While E1
// stalls, its operands are re-captured from the forwarding network (e1_rs*_fwd_i), because the
// producers move on through E2 and W. Handshakes: none; e1_stall_i and d_squash_i come from
// flops (od_pipe_ctrl) and force the issue count to 0. A cut instruction (CUT_PRED) in its
// issue cycle raises d_refetch_o instead of entering E1 (od_pipe_ctrl redirects to its pc).
module od_stage_d
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  // front end
  input  od_fetch_instr_t instr_i [NUM_SLOTS],
  output logic [1:0]      issue_count_o,
  // debug run control: block issue, or issue slot 0 alone
  input  logic            dbg_block_i,
  input  logic            dbg_single_i,
  // debug instruction injection: replaces D slot 0 (slot 1 empty); rs1 operand override
  input  logic            dbg_inj_valid_i,
  input  od_fetch_instr_t dbg_inj_instr_i,
  input  logic            dbg_inj_rs1_en_i,
  input  logic [31:0]     dbg_inj_rs1_i,
  // pipeline control
  input  logic                 e1_stall_i,
  input  logic                 d_squash_i,
  input  logic                 e1_redirect_i,
  input  logic [NUM_SLOTS-1:0] e1_kill_i,
  input  logic                 flush_i,
  // refetch of a cut instruction (CUT_PRED) in D slot 0 in the cycle it would issue: a
  // redirect to its own pc with prediction suppressed; it does not enter E1
  output logic                 d_refetch_o,
  output logic [31:0]          d_refetch_pc_o,
  // E1 registers and the forwarded E1 operands (re-captured while E1 stalls)
  output logic [NUM_SLOTS-1:0] e1_valid_o,
  output logic                 e1_p1_older_o,
  output od_e1_t               e1_o [NUM_SLOTS],
  input  logic [31:0]          e1_rs1_fwd_i [NUM_SLOTS],
  input  logic [31:0]          e1_rs2_fwd_i [NUM_SLOTS],
  input  logic [31:0]          e1_rs3_fwd_i [NUM_SLOTS],
  // scoreboard writers in E2 and W
  input  logic [NUM_SLOTS-1:0] e2_valid_i,
  input  od_ex_t               e2_i [NUM_SLOTS],
  // pipe 0 of W: the frm check uses its unit and CSR address
  input  logic                 w0_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  od_ex_t               w0_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [2:0]           frm_i,            // dynamic rounding mode (CSR frm)
  input  logic                 fs_off_i,         // mstatus.FS = Off: F instructions illegal
  // store buffer
  input  logic                 sb_empty_i,
  input  logic                 sb_full_i,
  input  logic                 sb_almost_full_i,
  // register-file writes of W: integer (two pipes, second destination of PLXY), FP
  input  logic                 rf_we_i    [W_RF_PORTS],
  input  logic [4:0]           rf_waddr_i [W_RF_PORTS],
  input  logic [31:0]          rf_wdata_i [W_RF_PORTS],
  input  logic                 frf_we_i    [NUM_SLOTS],
  input  logic [4:0]           frf_waddr_i [NUM_SLOTS],
  input  logic [31:0]          frf_wdata_i [NUM_SLOTS],
  // debugger's GPR port (last read and write ports of the integer register file)
  input  logic [4:0]           dbg_gpr_raddr_i,
  output logic [31:0]          dbg_gpr_rdata_o,
  input  logic                 dbg_gpr_we_i,
  input  logic [4:0]           dbg_gpr_waddr_i,
  input  logic [31:0]          dbg_gpr_wdata_i,
  // reasons of D for the event counters
  output logic                 ev_empty_o,
  output logic                 ev_load_use_o,
  output logic                 ev_mul_use_o,
  output logic                 ev_other_dep_o,
  output logic                 ev_sb_full_o,
  output logic                 ev_pair_refused_o
);

  localparam int unsigned NumRead = 2 * NUM_SLOTS + 1;
  localparam int unsigned NumWrite = W_RF_PORTS + 1;
  localparam int unsigned FpNumRead = 3 * NUM_SLOTS;

  // ------------------------------------------------------------------------------------------
  // Decode and register read
  // ------------------------------------------------------------------------------------------
  od_decoded_t dec_raw   [NUM_SLOTS];
  od_decoded_t dec       [NUM_SLOTS];
  logic [4:0]  rf_raddr  [NumRead];
  logic [31:0] rf_rdata  [NumRead];
  logic        rf_we     [NumWrite];
  logic [4:0]  rf_waddr  [NumWrite];
  logic [31:0] rf_wdata  [NumWrite];
  logic [4:0]  frf_raddr [FpNumRead];
  logic [31:0] frf_rdata [FpNumRead];

  od_fetch_instr_t d_instr [NUM_SLOTS];

  // An injected instruction takes the place of the front end's D instructions.
  always_comb begin
    d_instr[0] = dbg_inj_valid_i ? dbg_inj_instr_i : instr_i[0];
    d_instr[1] = instr_i[1];
    d_instr[1].valid = instr_i[1].valid && !dbg_inj_valid_i;
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_decode
    od_decoder u_decoder (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .instr_i  (d_instr[i]),
      .fp_off_i (fs_off_i),
      .dec_o    (dec_raw[i])
    );

    // The debug run control blocks issue (both slots) or lets slot 0 issue alone.
    always_comb begin
      dec[i] = dec_raw[i];
      dec[i].valid = d_instr[i].valid && !dbg_block_i && !((i == 1) && dbg_single_i);
    end

    assign rf_raddr[2*i] = dec[i].rs1;
    assign rf_raddr[2*i+1] = dec[i].rs2;
    assign frf_raddr[3*i] = dec[i].rs1;
    assign frf_raddr[3*i+1] = dec[i].rs2;
    assign frf_raddr[3*i+2] = dec[i].rs3;
  end

  // W ports first, the debugger's last (the higher index wins on a common address).
  for (genvar k = 0; k < W_RF_PORTS; k++) begin : gen_rf_wport
    assign rf_we[k] = rf_we_i[k];
    assign rf_waddr[k] = rf_waddr_i[k];
    assign rf_wdata[k] = rf_wdata_i[k];
  end
  assign rf_we[W_RF_PORTS] = dbg_gpr_we_i;
  assign rf_waddr[W_RF_PORTS] = dbg_gpr_waddr_i;
  assign rf_wdata[W_RF_PORTS] = dbg_gpr_wdata_i;
  assign rf_raddr[2*NUM_SLOTS] = dbg_gpr_raddr_i;
  assign dbg_gpr_rdata_o = rf_rdata[2*NUM_SLOTS];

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

  // FP register file: rs1, rs2 and rs3 of both D instructions; written at W by the FLW of pipe
  // 0 and the FPU of pipe 1.
  od_regfile #(
    .NumRead  (FpNumRead),
    .NumWrite (NUM_SLOTS),
    .ZeroReg  (1'b0)
  ) u_fp_regfile (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .raddr_i (frf_raddr),
    .rdata_o (frf_rdata),
    .we_i    (frf_we_i),
    .waddr_i (frf_waddr_i),
    .wdata_i (frf_wdata_i)
  );

  // ------------------------------------------------------------------------------------------
  // Branch targets and prediction compares (per slot, before the pipe selection)
  // ------------------------------------------------------------------------------------------
  // One adder for the sequential pc and one for pc + imm, in parallel; the compares with the
  // predicted pc follow them. taken_is_seq compares the immediate with the instruction length
  // (pc + imm == pc + 2/4), with no adder in front.
  logic [31:0] d_seq_pc       [NUM_SLOTS];
  logic [31:0] d_taken_pc     [NUM_SLOTS];
  logic [31:0] d_pred_pc      [NUM_SLOTS];
  logic        d_seq_ok       [NUM_SLOTS];
  logic        d_taken_ok     [NUM_SLOTS];
  logic        d_taken_is_seq [NUM_SLOTS];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_target
    assign d_seq_pc[i] = dec[i].pc + (dec[i].compressed ? 32'd2 : 32'd4);
    assign d_taken_pc[i] = dec[i].pc + dec[i].imm;
    assign d_pred_pc[i] = dec[i].pred_taken ? dec[i].pred_target : d_seq_pc[i];
    assign d_taken_is_seq[i] = (dec[i].imm == (dec[i].compressed ? 32'd2 : 32'd4));
    assign d_seq_ok[i] = !dec[i].pred_taken || (dec[i].pred_target == d_seq_pc[i]);
    assign d_taken_ok[i] = dec[i].pred_taken ? (dec[i].pred_target == d_taken_pc[i]) :
                           d_taken_is_seq[i];
  end

  // ------------------------------------------------------------------------------------------
  // Issue
  // ------------------------------------------------------------------------------------------
  od_decoded_t          e1_dec [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e1_exc;
  logic                 e1_store;
  logic [NUM_SLOTS-1:0] pipe_valid;
  logic [NUM_SLOTS-1:0] pipe_sel;
  logic                 p1_older;
  logic [NUM_SLOTS-1:0] d_exc;
  od_exc_cause_e        d_cause [NUM_SLOTS];
  logic [31:0]          d_tval  [NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e1_view
    assign e1_dec[p] = e1_o[p].dec;
    assign e1_exc[p] = e1_o[p].exc;
  end

  assign e1_store = e1_valid_o[0] && (e1_dec[0].unit == UNIT_LSU) && e1_dec[0].mem_store;

  // CSR instructions in E2: their result reaches only the register file, and they may write
  // DSPFLAGS at W.
  logic [NUM_SLOTS-1:0] e2_csr;
  logic [4:0]           e2_csr_rd [NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_csr
    assign e2_csr[p] = e2_valid_i[p] && (e2_i[p].unit == UNIT_CSR);
    assign e2_csr_rd[p] = e2_i[p].rd_we ? e2_i[p].rd : 5'd0;
  end

  // FPU instruction in E2 (pipe 1): its destination stays busy until W.
  logic e2_fpu_wr;
  assign e2_fpu_wr = e2_valid_i[1] && (e2_i[1].unit == UNIT_FPU) &&
                     (e2_i[1].rd_we || e2_i[1].frd_we);

  // A CSR instruction on frm or fcsr in E1, E2 or W (pipe 0): frm is written at the end of its
  // W, so an FP instruction with dynamic rounding waits in D until it has left W.
  function automatic logic is_frm_csr(input logic [11:0] addr);
    return (addr == CSR_FRM) || (addr == CSR_FCSR);
  endfunction

  logic frm_busy;
  logic e1_frm_csr;
  logic e2_frm_csr;
  logic w_frm_csr;

  assign e1_frm_csr = (e1_dec[0].unit == UNIT_CSR) && is_frm_csr(e1_dec[0].csr_addr);
  assign e2_frm_csr = e2_csr[0] && is_frm_csr(e2_i[0].csr_addr);
  assign w_frm_csr = (w0_i.unit == UNIT_CSR) && is_frm_csr(w0_i.csr_addr);
  assign frm_busy = (e1_valid_o[0] && e1_frm_csr) || e2_frm_csr || (w0_valid_i && w_frm_csr);

  od_issue u_issue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .d_instr_i        (dec),
    .e1_hold_i        (e1_stall_i),
    .flush_i          (d_squash_i),
    .e1_dec_i         (e1_dec),
    .e1_live_i        (e1_valid_o & ~e1_exc),
    .e2_csr_i         (e2_csr),
    .e2_csr_rd_i      (e2_csr_rd),
    .e2_fpu_wr_i      (e2_fpu_wr),
    .e2_fpu_rd_class_i(e2_i[1].frd_we ? RC_FP : RC_INT),
    .e2_fpu_rd_i      (e2_i[1].rd),
    .frm_i            (frm_i),
    .frm_busy_i       (frm_busy),
    .e1_store_i       (e1_store),
    .sb_empty_i       (sb_empty_i),
    .sb_full_i        (sb_full_i),
    .sb_almost_full_i (sb_almost_full_i),
    .issue_count_o    (issue_count_o),
    .pipe_valid_o     (pipe_valid),
    .pipe_sel_o       (pipe_sel),
    .p1_older_o       (p1_older),
    .d_exc_o          (d_exc),
    .d_cause_o        (d_cause),
    .d_tval_o         (d_tval),
    .ev_empty_o       (ev_empty_o),
    .ev_load_use_o    (ev_load_use_o),
    .ev_mul_use_o     (ev_mul_use_o),
    .ev_other_dep_o   (ev_other_dep_o),
    .ev_sb_full_o     (ev_sb_full_o),
    .ev_pair_refused_o(ev_pair_refused_o)
  );

  // ------------------------------------------------------------------------------------------
  // E1 registers
  // ------------------------------------------------------------------------------------------
  // An instruction killed by the older one of its pair leaves; the late E1 redirect only
  // clears the valid bits of what D issues in its cycle. A cut instruction issues alone, so
  // its D redirect clears both.
  logic e1_adv;
  assign e1_adv = !e1_stall_i;

  // The cut instruction is presented alone and issues alone (od_issue), so an issue count of
  // one with slot 0 cut is its issue cycle.
  assign d_refetch_o    = d_instr[0].valid && (dec[0].cut == CUT_PRED) && (issue_count_o != 2'd0);
  assign d_refetch_pc_o = d_instr[0].pc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_o <= '0;
      e1_p1_older_o <= 1'b0;
    end else if (flush_i) begin
      e1_valid_o <= '0;
    end else if (e1_adv) begin
      e1_valid_o <= (e1_redirect_i || d_refetch_o) ? '0 : pipe_valid;
      e1_p1_older_o <= p1_older;
    end else begin
      e1_valid_o <= e1_valid_o & ~e1_kill_i;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e1_regs
    logic s;
    assign s = pipe_sel[p];

    always_ff @(posedge clk_i) begin
      if (e1_adv) begin
        if (pipe_valid[p]) begin
          e1_o[p].dec <= dec[s];
          if (dbg_inj_valid_i && dbg_inj_rs1_en_i) begin
            e1_o[p].rs1 <= dbg_inj_rs1_i;
          end else begin
            e1_o[p].rs1 <= (dec[s].rs1_class == RC_FP) ? frf_rdata[3*s] : rf_rdata[2*s];
          end
          e1_o[p].rs2 <= (dec[s].rs2_class == RC_FP) ? frf_rdata[3*s+1] : rf_rdata[2*s+1];
          e1_o[p].rs3 <= frf_rdata[3*s+2];
          e1_o[p].exc <= d_exc[s] && (dec[s].cut != CUT_PRED);
          e1_o[p].refetch <= (dec[s].cut == CUT_PRED);
          e1_o[p].cause <= d_cause[s];
          e1_o[p].tval <= d_tval[s];
          e1_o[p].seq_pc <= d_seq_pc[s];
          e1_o[p].taken_pc <= d_taken_pc[s];
          e1_o[p].pred_pc <= d_pred_pc[s];
          e1_o[p].seq_ok <= d_seq_ok[s];
          e1_o[p].taken_ok <= d_taken_ok[s];
          e1_o[p].taken_is_seq <= d_taken_is_seq[s];
        end
      end else if (e1_valid_o[p]) begin
        e1_o[p].rs1 <= e1_rs1_fwd_i[p];
        e1_o[p].rs2 <= e1_rs2_fwd_i[p];
        e1_o[p].rs3 <= e1_rs3_fwd_i[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // The issue count never exceeds what the align unit presents.
  a_issue_le_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_count_o <= 2'(d_instr[0].valid) + 2'(d_instr[1].valid)));
  // Nothing issues while E1 stalls or D is squashed after a redirect.
  a_no_issue_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_stall_i || d_squash_i) || (issue_count_o == 2'd0)));
  // A lone instruction in E1 sits in the pipe its order bit names.
  a_e1_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_o == 2'b10) || e1_p1_older_o));
  // Pipe 1 never holds a store, so allocation and branch resolution never share a cycle.
  a_store_pipe0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_o[1] && (e1_dec[1].unit inside {UNIT_LSU, UNIT_BRANCH, UNIT_CSR,
                                                UNIT_SYS, UNIT_AGU}))));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
