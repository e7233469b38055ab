// od_commit: W stage of the core: exceptions known only at W (ECALL, EBREAK, mret privilege,
// CSR access), the choice of the instructions that retire or trap in program order, trap
// entry and return, FENCE.I, and the CSR file (od_csr) with the CSR instruction of the pair.
//
// Exceptions are precise: the older W instruction with an exception traps and the younger is
// squashed; a younger one with an exception traps after the older retires. flush_o (trap,
// mret or FENCE.I) squashes E2, E1, D and the front end in the same cycle and redirects
// fetch to flush_pc_o. Combinational from the W registers; the CSR file updates at the end of
// the cycle. The DSP-extension CSRs DSPSTAT and DSPFLAGS are held by the branch file. The
// exception flags of the FP instruction retiring in W go to fflags (fflags_acc_*); frm_o is
// the dynamic rounding mode for issue and E1.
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
  // W registers
  input  od_ex_t               w_i [NUM_SLOTS],
  input  logic [NUM_SLOTS-1:0] w_valid_i,
  input  logic                 w_p1_older_i,
  // retirement
  output logic [NUM_SLOTS-1:0] retire_o,
  output logic [NUM_SLOTS-1:0] trapped_o,
  output logic                 trap_o,
  output logic                 mret_o,
  output logic                 flush_o,
  output logic [31:0]          flush_pc_o,
  output logic [31:0]          trap_pc_o,
  output logic [31:0]          mepc_o,
  // CSR file
  output logic [31:0]          csr_rdata_o,
  output od_priv_e             priv_o,
  input  logic [31:0]          dspstat_i,
  input  logic [31:0]          dspflags_i,
  output logic                 dspstat_we_o,
  output logic                 dspflags_we_o,
  output logic [31:0]          dsp_wdata_o,
  // F extension: flags of the FP instruction retiring in W, dynamic rounding mode
  input  logic                 fflags_acc_valid_i,
  input  logic [4:0]           fflags_acc_i,
  output logic [2:0]           frm_o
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
        SYS_MRET: begin
          w_exc[0] = (priv != PRIV_M);
          w_cause[0] = EXC_ILLEGAL;
          w_tval[0] = w_i[0].insn;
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

  assign wo = w_p1_older_i;
  assign wy = !w_p1_older_i;
  assign take_older = w_valid_i[wo] && w_exc[wo];
  assign take_younger = w_valid_i[wy] && w_exc[wy] && !take_older;
  assign trap = take_older || take_younger;
  assign trap_pipe = take_older ? wo : wy;

  always_comb begin
    retire = '0;
    trapped = '0;
    retire[wo] = w_valid_i[wo] && !w_exc[wo];
    trapped[wo] = take_older;
    retire[wy] = w_valid_i[wy] && !w_exc[wy] && !take_older;
    trapped[wy] = take_younger;
  end

  assign mret = retire[0] && (w_i[0].unit == UNIT_SYS) && (w_i[0].sys_op == SYS_MRET);
  assign fence_i = retire[0] && (w_i[0].unit == UNIT_SYS) && (w_i[0].sys_op == SYS_FENCE_I);
  assign flush_o = trap || mret || fence_i;
  assign flush_pc_o = trap ? trap_pc : (mret ? mepc : w_i[0].next_pc);

  od_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hwloop_hit_i   (hwloop_hit_i),
    .hwloop_rdata_i (hwloop_rdata_i),
    .hwloop_we_o    (hwloop_we_o),
    .csr_valid_i   (csr_valid),
    .csr_op_i      (w_i[0].csr_op),
    .csr_addr_i    (w_i[0].csr_addr),
    .csr_wdata_i   (w_i[0].csr_wdata),
    .csr_write_i   (w_i[0].csr_write),
    .csr_rdata_o   (csr_rdata),
    .csr_illegal_o (csr_illegal),
    .trap_i        (trap),
    .trap_irq_i    (1'b0),
    .trap_cause_i  (w_cause[trap_pipe]),
    .trap_tval_i   (w_tval[trap_pipe]),
    .trap_epc_i    (w_i[trap_pipe].pc),
    .mret_i        (mret),
    .trap_pc_o     (trap_pc),
    .mepc_o        (mepc),
    .priv_o        (priv),
    .instret_inc_i (2'(retire[0]) + 2'(retire[1])),
    .fflags_acc_valid_i (fflags_acc_valid_i),
    .fflags_acc_i  (fflags_acc_i),
    .frm_o         (frm_o),
    .dspstat_i     (dspstat_i),
    .dspflags_i    (dspflags_i),
    .dspstat_we_o  (dspstat_we_o),
    .dspflags_we_o (dspflags_we_o),
    .dsp_wdata_o   (dsp_wdata_o)
  );

  assign retire_o = retire;
  assign trapped_o = trapped;
  assign trap_o = trap;
  assign mret_o = mret;
  assign trap_pc_o = trap_pc;
  assign mepc_o = mepc;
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
  a_trap_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!trap || $onehot(trapped)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule


