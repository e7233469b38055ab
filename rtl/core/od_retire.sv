// od_retire: retirement port of the core (RVFI layout), in program order.
//
// For each pipe, the instruction leaving W this cycle (retire_i: retired, trapped_i: took its
// exception) is described from its W register and the register-file writes of the cycle:
// destination and data (rd_we_i/rd_wdata_i; the second destination of the dual X/Y load on
// pipe 0; the FP destination frd_we_i/frd_wdata_i), memory access in the word (masks select
// bytes; no access gives address 0; a load past its word reports the next word in
// mem_rmask_hi / mem_rdata_hi, else 0; PLXY: the X half), next pc (the trap handler for a
// trapped instruction, mepc for mret). The older pipe (w_p1_older_i) goes to rvfi_o[0].
// rvfi_o is registered: it reports the instructions that left W in the previous cycle. order
// counts retired and trapped instructions from 0; the first instruction after a trap or an
// interrupt entry (entry_i) has intr set, and after an interrupt entry intr_cause and
// intr_level name the interrupt (the last one, when several entries precede it).
module od_retire
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // W stage
  input  od_ex_t      w_i          [NUM_SLOTS],
  input  logic        w_p1_older_i,
  input  logic [3:0]  w_rmask_hi_i,               // pipe 0: bytes of the next word a load read
  input  logic [31:0] w_rdata_hi_i,               // ... and that word
  input  logic        retire_i     [NUM_SLOTS],
  input  logic        trapped_i    [NUM_SLOTS],
  input  logic        rd_we_i      [NUM_SLOTS],
  input  logic [31:0] rd_wdata_i   [NUM_SLOTS],
  input  logic        rd2_we_i,                   // pipe 0 second destination written
  input  logic        frd_we_i     [NUM_SLOTS],   // FP register rd written
  input  logic [31:0] frd_wdata_i  [NUM_SLOTS],
  input  logic        trap_i,
  input  logic [31:0] trap_pc_i,
  input  logic        mret_i,
  input  logic [31:0] mepc_i,
  input  od_priv_e    priv_i,
  input  logic        entry_i,
  input  logic [31:0] entry_cause_i,
  input  logic [IRQ_PRIO_W-1:0] entry_level_i,
  // retirement port
  output od_rvfi_t    rvfi_o       [NUM_SLOTS]
);

  od_rvfi_t    rvfi_pipe [NUM_SLOTS];
  od_rvfi_t    rvfi_q    [NUM_SLOTS];
  od_rvfi_t    rvfi_d    [NUM_SLOTS];
  logic [63:0] order_q;
  logic        intr_pending_q;
  logic [31:0] intr_cause_q;
  logic [IRQ_PRIO_W-1:0] intr_level_q;
  logic [1:0]  reported;
  logic        wo;
  logic        wy;

  assign wo = w_p1_older_i;
  assign wy = !w_p1_older_i;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_rvfi
    always_comb begin
      rvfi_pipe[p] = '0;
      rvfi_pipe[p].valid = retire_i[p] || trapped_i[p];
      rvfi_pipe[p].insn = w_i[p].insn;
      rvfi_pipe[p].trap = trapped_i[p];
      rvfi_pipe[p].mode = priv_i;
      rvfi_pipe[p].rs1_addr = w_i[p].rs1_addr;
      rvfi_pipe[p].rs2_addr = w_i[p].rs2_addr;
      rvfi_pipe[p].rs1_rdata = w_i[p].rs1_rdata;
      rvfi_pipe[p].rs2_rdata = w_i[p].rs2_rdata;
      rvfi_pipe[p].pc_rdata = w_i[p].pc;
      if (trapped_i[p]) begin
        rvfi_pipe[p].pc_wdata = trap_pc_i;
      end else begin
        rvfi_pipe[p].pc_wdata = ((p == 0) && mret_i) ? mepc_i : w_i[p].next_pc;
        if (rd_we_i[p]) begin
          rvfi_pipe[p].rd_addr = w_i[p].rd;
          rvfi_pipe[p].rd_wdata = rd_wdata_i[p];
        end
        if (frd_we_i[p]) begin
          rvfi_pipe[p].frd_we = 1'b1;
          rvfi_pipe[p].frd_addr = w_i[p].rd;
          rvfi_pipe[p].frd_wdata = frd_wdata_i[p];
        end
        if ((p == 0) && rd2_we_i) begin
          rvfi_pipe[p].rd2_addr = w_i[p].rd2;
          rvfi_pipe[p].rd2_wdata = w_i[p].result2;
        end
        rvfi_pipe[p].mem_addr = {w_i[p].mem_addr[31:2], 2'b00};
        rvfi_pipe[p].mem_rmask = w_i[p].mem_rmask;
        rvfi_pipe[p].mem_wmask = w_i[p].mem_wmask;
        rvfi_pipe[p].mem_rdata = (w_i[p].mem_rmask != '0) ? w_i[p].mem_rdata : 32'h0;
        rvfi_pipe[p].mem_wdata = w_i[p].mem_wdata;
        if ((p == 0) && (w_rmask_hi_i != '0)) begin
          rvfi_pipe[p].mem_rmask_hi = w_rmask_hi_i;
          rvfi_pipe[p].mem_rdata_hi = w_rdata_hi_i;
        end
        if ((w_i[p].mem_rmask == '0) && (w_i[p].mem_wmask == '0)) begin
          rvfi_pipe[p].mem_addr = '0;
        end
      end
    end
  end

  // Program order: the older pipe first; a lone younger cannot occur.
  always_comb begin
    rvfi_d[0] = rvfi_pipe[wo].valid ? rvfi_pipe[wo] : rvfi_pipe[wy];
    rvfi_d[1] = (rvfi_pipe[wo].valid && rvfi_pipe[wy].valid) ? rvfi_pipe[wy] : '0;
    reported = 2'(rvfi_d[0].valid) + 2'(rvfi_d[1].valid);
    rvfi_d[0].order = order_q;
    rvfi_d[1].order = order_q + 64'd1;
    rvfi_d[0].intr = rvfi_d[0].valid && intr_pending_q;
    rvfi_d[0].intr_cause = rvfi_d[0].intr ? intr_cause_q : 32'h0;
    rvfi_d[0].intr_level = rvfi_d[0].intr ? intr_level_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvfi_q[0] <= '0;
      rvfi_q[1] <= '0;
      order_q <= '0;
      intr_pending_q <= 1'b0;
      intr_cause_q <= '0;
      intr_level_q <= '0;
    end else begin
      rvfi_q[0] <= rvfi_d[0];
      rvfi_q[1] <= rvfi_d[1];
      order_q <= order_q + 64'(reported);
      if (trap_i || entry_i) begin
        intr_pending_q <= 1'b1;
      end else if (reported != 2'd0) begin
        intr_pending_q <= 1'b0;
      end
      // An entry before the next report names its interrupt; an exception alone names none.
      if (entry_i) begin
        intr_cause_q <= entry_cause_i;
        intr_level_q <= entry_level_i;
      end else if (reported != 2'd0) begin
        intr_cause_q <= '0;
        intr_level_q <= '0;
      end
    end
  end

  assign rvfi_o = rvfi_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Retirement in program order: a second report only with a first.
  a_rvfi_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rvfi_o[1].valid || rvfi_o[0].valid));
  // A second destination only with a retired instruction of pipe 0.
  a_rd2_retired :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rd2_we_i || retire_i[0]));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
