// od_core: back end of the Omaha-DSP pipeline: D-stage decode and issue, E1, E2 and W.
//
// D: two decoders, the register file read (write-through from W) and od_issue, which returns
// issue_count_o (0..2) to the align unit in the same cycle. Pipe 0 takes LSU, branch, ALU,
// CSR and system instructions; pipe 1 takes ALU, MUL and DIV; a program-order bit travels
// with the pair. E1: operands are forwarded from the E2 and W result registers; ALUs, branch
// resolution (pipe 0), LSU address and DTCM request or store-buffer allocation, MUL stage 1,
// the iterative divider (holds E1 for 34 cycles). E2: load data, MUL stage 2. W: exceptions
// are taken (precise), results written, stores committed, CSRs read and written.
// Latencies: an ALU result feeds the next instruction with no stall; a load or MUL result
// feeds a consumer one cycle later (one stall at distance 1); a CSR read result reaches only
// the register file (two stalls at distance 1). A mispredict in E1 redirects the front end
// in the same cycle (redirect_o, registered by fetch), a trap, mret or FENCE.I at W likewise.
// Only D and E1 stall; E2 and W always advance (a bubble enters E2 while E1 holds).
// WFI retires as a no-operation (no interrupt sources exist yet): sleeping_o stays 0.
// rvfi_o is registered: it reports the instructions that left W in the previous cycle,
// rvfi_o[0] the older one.
module od_core
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  // front end (D stage)
  input  od_fetch_instr_t instr_i [NUM_SLOTS],
  output logic [1:0]      issue_count_o,
  output od_redirect_t    redirect_o,
  output od_bp_update_t   bp_update_o,
  // data TCMs
  output tcm_req_t        xdtcm_req_o,
  input  tcm_rsp_t        xdtcm_rsp_i,
  output tcm_req_t        ydtcm_req_o,
  input  tcm_rsp_t        ydtcm_rsp_i,
  // status
  output logic            sleeping_o,   // WFI
  // retirement
  output od_rvfi_t        rvfi_o [NUM_SLOTS]
);

  localparam int unsigned NumRead = 4;
  localparam int unsigned NumWrite = 3;
  localparam int unsigned NumWr = 4;  // scoreboard writers: E1 and E2 of both pipes

  // State of an instruction after E1 (E2 and W pipeline registers).
  typedef struct packed {
    logic [31:0]   pc;
    logic [31:0]   insn;
    od_unit_e      unit;
    logic          load;
    logic          store;
    logic          rd_we;
    logic [4:0]    rd;
    logic [31:0]   result;
    logic          exc;
    od_exc_cause_e cause;
    logic [31:0]   tval;
    logic [31:0]   next_pc;
    od_sys_op_e    sys_op;
    od_csr_op_e    csr_op;
    logic [11:0]   csr_addr;
    logic [31:0]   csr_wdata;
    logic          csr_write;
    logic [4:0]    rs1_addr;
    logic [4:0]    rs2_addr;
    logic [31:0]   rs1_rdata;
    logic [31:0]   rs2_rdata;
    logic [31:0]   mem_addr;
    logic [3:0]    mem_rmask;
    logic [3:0]    mem_wmask;
    logic [31:0]   mem_wdata;
    logic [31:0]   mem_rdata;
  } ex_t;

  // ------------------------------------------------------------------------------------------
  // Signals crossing stages
  // ------------------------------------------------------------------------------------------
  logic                 flush_w;        // trap, mret or FENCE.I at W: flush E2, E1, D, front
  logic [31:0]          flush_w_pc;
  logic                 e1_redirect;    // mispredict resolved in E1
  logic [31:0]          e1_redirect_pc;
  logic                 e1_adv;         // E1 moves to E2 at the end of the cycle
  logic [NUM_SLOTS-1:0] e1_kill;        // younger E1 instruction squashed by an older one

  // ------------------------------------------------------------------------------------------
  // D: decode, register read, issue
  // ------------------------------------------------------------------------------------------
  od_decoded_t          dec_raw [NUM_SLOTS];
  od_decoded_t          dec     [NUM_SLOTS];
  logic [4:0]           rf_raddr [NumRead];
  logic [31:0]          rf_rdata [NumRead];
  logic                 rf_we    [NumWrite];
  logic [4:0]           rf_waddr [NumWrite];
  logic [31:0]          rf_wdata [NumWrite];

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_decode
    od_decoder u_decoder (
      .instr_i (instr_i[i]),
      .dec_o   (dec_raw[i])
    );

    always_comb begin
      dec[i] = dec_raw[i];
      dec[i].valid = instr_i[i].valid;
    end

    assign rf_raddr[2*i] = dec[i].rs1;
    assign rf_raddr[2*i+1] = dec[i].rs2;
  end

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

  // E1 pipeline registers (declared here: the scoreboard reads them)
  logic [NUM_SLOTS-1:0] e1_valid_q;
  logic                 e1_p1_older_q;
  od_decoded_t          e1_dec_q  [NUM_SLOTS];
  logic [31:0]          e1_rs1_q  [NUM_SLOTS];
  logic [31:0]          e1_rs2_q  [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e1_exc_q;
  od_exc_cause_e        e1_cause_q [NUM_SLOTS];
  logic [31:0]          e1_tval_q  [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e2_valid_q;
  ex_t                  e2_q [NUM_SLOTS];

  // Scoreboard writers: results that an E1 consumer of the next cycle cannot take from the
  // forwarding network. Loads and MULs in E1 deliver from W; CSR reads only through the
  // register file, so they block from E1 and E2.
  logic [NumWr-1:0]     wr_rd;
  od_reg_class_e        wr_rd_class [NumWr];
  logic [4:0]           wr_rd_addr  [NumWr];
  logic [NumWr-1:0]     wr_acc;
  logic [1:0]           wr_acc_addr [NumWr];
  logic [NumWr-1:0]     wr_flags;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_sb_writers
    logic late;
    assign late = ((e1_dec_q[p].unit == UNIT_LSU) && !e1_dec_q[p].mem_store) ||
                  (e1_dec_q[p].unit == UNIT_MUL) || (e1_dec_q[p].unit == UNIT_CSR);
    assign wr_rd[p] = e1_valid_q[p] && !e1_exc_q[p] && e1_dec_q[p].rd_we && late;
    assign wr_rd_class[p] = e1_dec_q[p].rd_class;
    assign wr_rd_addr[p] = e1_dec_q[p].rd;
    assign wr_rd[NUM_SLOTS+p] = e2_valid_q[p] && e2_q[p].rd_we && (e2_q[p].unit == UNIT_CSR);
    assign wr_rd_class[NUM_SLOTS+p] = RC_INT;
    assign wr_rd_addr[NUM_SLOTS+p] = e2_q[p].rd;
    // The accumulator and flag writers arrive with the MAC unit and the branch file.
    assign wr_acc[p] = 1'b0;
    assign wr_acc[NUM_SLOTS+p] = 1'b0;
    assign wr_acc_addr[p] = e1_dec_q[p].acc_dst;
    assign wr_acc_addr[NUM_SLOTS+p] = '0;
    assign wr_flags[p] = 1'b0;
    assign wr_flags[NUM_SLOTS+p] = 1'b0;
  end

  logic                 e1_store;
  logic                 sb_empty;
  logic                 sb_full;
  logic                 sb_almost_full;
  logic [1:0]           issue_count;
  logic [NUM_SLOTS-1:0] pipe_valid;
  logic [NUM_SLOTS-1:0] pipe_sel;
  logic                 p1_older;
  logic [NUM_SLOTS-1:0] d_exc;
  od_exc_cause_e        d_cause [NUM_SLOTS];
  logic [31:0]          d_tval  [NUM_SLOTS];

  assign e1_store = e1_valid_q[0] && (e1_dec_q[0].unit == UNIT_LSU) && e1_dec_q[0].mem_store;

  od_issue #(
    .NumWr(NumWr)
  ) u_issue (
    .d_instr_i        (dec),
    .e1_hold_i        (!e1_adv),
    .flush_i          (flush_w || e1_redirect),
    .wr_rd_i          (wr_rd),
    .wr_rd_class_i    (wr_rd_class),
    .wr_rd_addr_i     (wr_rd_addr),
    .wr_acc_i         (wr_acc),
    .wr_acc_addr_i    (wr_acc_addr),
    .wr_flags_i       (wr_flags),
    .e1_store_i       (e1_store),
    .sb_empty_i       (sb_empty),
    .sb_full_i        (sb_full),
    .sb_almost_full_i (sb_almost_full),
    .issue_count_o    (issue_count),
    .pipe_valid_o     (pipe_valid),
    .pipe_sel_o       (pipe_sel),
    .p1_older_o       (p1_older),
    .d_exc_o          (d_exc),
    .d_cause_o        (d_cause),
    .d_tval_o         (d_tval)
  );

  assign issue_count_o = issue_count;

  // ------------------------------------------------------------------------------------------
  // E1: operand forwarding. W first, then E2, so that the younger result wins.
  // ------------------------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] w_valid_q;
  ex_t                  w_q [NUM_SLOTS];
  logic [31:0]          e1_rs1 [NUM_SLOTS];
  logic [31:0]          e1_rs2 [NUM_SLOTS];

  always_comb begin
    for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
      e1_rs1[p] = e1_rs1_q[p];
      e1_rs2[p] = e1_rs2_q[p];
      for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
        if (w_valid_q[q] && w_q[q].rd_we && (w_q[q].rd == e1_dec_q[p].rs1)) begin
          e1_rs1[p] = w_q[q].result;
        end
        if (w_valid_q[q] && w_q[q].rd_we && (w_q[q].rd == e1_dec_q[p].rs2)) begin
          e1_rs2[p] = w_q[q].result;
        end
      end
      for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
        if (e2_valid_q[q] && e2_q[q].rd_we && (e2_q[q].rd == e1_dec_q[p].rs1)) begin
          e1_rs1[p] = e2_q[q].result;
        end
        if (e2_valid_q[q] && e2_q[q].rd_we && (e2_q[q].rd == e1_dec_q[p].rs2)) begin
          e1_rs2[p] = e2_q[q].result;
        end
      end
    end
  end

  // E1 registers. While E1 holds, the operands are re-captured from the forwarding network,
  // because the producers move on through E2 and W.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= '0;
      e1_p1_older_q <= 1'b0;
    end else if (flush_w) begin
      e1_valid_q <= '0;
    end else if (e1_adv) begin
      e1_valid_q <= e1_redirect ? '0 : pipe_valid;
      e1_p1_older_q <= p1_older;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e1_regs
    always_ff @(posedge clk_i) begin
      if (e1_adv) begin
        if (pipe_valid[p]) begin
          e1_dec_q[p] <= dec[pipe_sel[p]];
          e1_rs1_q[p] <= rf_rdata[2*pipe_sel[p]];
          e1_rs2_q[p] <= rf_rdata[2*pipe_sel[p]+1];
          e1_exc_q[p] <= d_exc[pipe_sel[p]];
          e1_cause_q[p] <= d_cause[pipe_sel[p]];
          e1_tval_q[p] <= d_tval[pipe_sel[p]];
        end
      end else if (e1_valid_q[p]) begin
        e1_rs1_q[p] <= e1_rs1[p];
        e1_rs2_q[p] <= e1_rs2[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1: execution
  // ------------------------------------------------------------------------------------------
  logic [31:0]          alu_a [NUM_SLOTS];
  logic [31:0]          alu_b [NUM_SLOTS];
  logic [31:0]          alu_result [NUM_SLOTS];
  logic [31:0]          seq_pc [NUM_SLOTS];
  logic [31:0]          pred_pc [NUM_SLOTS];
  logic [31:0]          next_pc [NUM_SLOTS];
  logic [NUM_SLOTS-1:0] e1_ok;          // valid with no exception from D
  logic [NUM_SLOTS-1:0] mispredict;
  logic                 br_taken;
  logic [31:0]          br_next_pc;
  logic [31:0]          br_link;
  logic                 is_branch;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_alu
    assign e1_ok[p] = e1_valid_q[p] && !e1_exc_q[p];
    assign alu_a[p] = e1_dec_q[p].use_pc ? e1_dec_q[p].pc : e1_rs1[p];
    assign alu_b[p] = e1_dec_q[p].use_imm ? e1_dec_q[p].imm : e1_rs2[p];
    assign seq_pc[p] = e1_dec_q[p].pc + (e1_dec_q[p].compressed ? 32'd2 : 32'd4);
    assign pred_pc[p] = e1_dec_q[p].pred_taken ? e1_dec_q[p].pred_target : seq_pc[p];

    od_alu u_alu (
      .op_i     (e1_dec_q[p].alu_op),
      .a_i      (alu_a[p]),
      .b_i      (alu_b[p]),
      .result_o (alu_result[p])
    );
  end

  od_branch_unit u_branch_unit (
    .op_i         (e1_dec_q[0].br_op),
    .rs1_i        (e1_rs1[0]),
    .rs2_i        (e1_rs2[0]),
    .pc_i         (e1_dec_q[0].pc),
    .imm_i        (e1_dec_q[0].imm),
    .compressed_i (e1_dec_q[0].compressed),
    .taken_o      (br_taken),
    .next_pc_o    (br_next_pc),
    .link_o       (br_link)
  );

  // Resolution: every instruction in E1 checks the pc the front end predicted after it (a
  // non-branch predicted taken is a mispredict too). The older mispredict wins and squashes
  // the younger instruction of the pair.
  logic o1;  // pipe of the older E1 instruction
  assign o1 = e1_p1_older_q;
  assign is_branch = e1_ok[0] && (e1_dec_q[0].unit == UNIT_BRANCH);
  assign next_pc[0] = is_branch ? br_next_pc : seq_pc[0];
  assign next_pc[1] = seq_pc[1];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_resolve
    assign mispredict[p] = e1_ok[p] && (next_pc[p] != pred_pc[p]);
    assign e1_kill[p] = (p != 32'(o1)) && mispredict[o1];
  end

  assign e1_redirect = e1_adv && !flush_w && (mispredict[o1] || mispredict[!o1]);
  assign e1_redirect_pc = mispredict[o1] ? next_pc[o1] : next_pc[!o1];

  always_comb begin
    bp_update_o = '0;
    bp_update_o.valid = e1_adv && !flush_w && is_branch && !e1_kill[0];
    bp_update_o.pc = e1_dec_q[0].pc;
    bp_update_o.compressed = e1_dec_q[0].compressed;
    bp_update_o.is_cond = !(e1_dec_q[0].br_op inside {BR_JAL, BR_JALR});
    bp_update_o.is_call = (e1_dec_q[0].br_op inside {BR_JAL, BR_JALR}) && e1_dec_q[0].rd_we &&
                          (e1_dec_q[0].rd inside {5'd1, 5'd5});
    bp_update_o.is_ret = (e1_dec_q[0].br_op == BR_JALR) && (e1_dec_q[0].rd == 5'd0) &&
                         (e1_dec_q[0].rs1 inside {5'd1, 5'd5});
    bp_update_o.taken = br_taken;
    bp_update_o.target = br_next_pc;
    bp_update_o.mispredict = mispredict[0];
  end

  // Multiplier (pipe 1): stage 1 in E1, result in E2.
  logic        mul_valid;
  logic [31:0] mul_result;

  assign mul_valid = e1_ok[1] && (e1_dec_q[1].unit == UNIT_MUL);

  od_mul u_mul (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .valid_i  (mul_valid),
    .en_i     (e1_adv),
    .op_i     (e1_dec_q[1].mul_op),
    .a_i      (e1_rs1[1]),
    .b_i      (e1_rs2[1]),
    .result_o (mul_result)
  );

  // Divider (pipe 1): holds E1 from its start until its result is taken into E2. A result
  // that completes while the LSU of the partner still holds E1 is kept in div_done_q.
  logic        div_in_e1;
  logic        div_start;
  logic        div_busy;
  logic        div_done;
  logic [31:0] div_result;
  logic        div_done_q;
  logic [31:0] div_result_q;
  logic        div_hold;
  logic [31:0] div_value;

  assign div_in_e1 = e1_ok[1] && (e1_dec_q[1].unit == UNIT_DIV);
  assign div_start = div_in_e1 && !div_busy && !div_done_q && !flush_w;
  assign div_hold = div_in_e1 && !div_done && !div_done_q;
  assign div_value = div_done_q ? div_result_q : div_result;

  od_div u_div (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .start_i  (div_start),
    .kill_i   (flush_w),
    .op_i     (e1_dec_q[1].div_op),
    .a_i      (e1_rs1[1]),
    .b_i      (e1_rs2[1]),
    .busy_o   (div_busy),
    .done_o   (div_done),
    .result_o (div_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_done_q <= 1'b0;
    end else if (flush_w || e1_adv) begin
      div_done_q <= 1'b0;
    end else if (div_done) begin
      div_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (div_done) begin
      div_result_q <= div_result;
    end
  end

  // Load-store unit (pipe 0)
  logic          lsu_valid;
  logic          lsu_hold;
  logic          lsu_exc;
  od_exc_cause_e lsu_cause;
  logic [31:0]   lsu_addr;
  logic [3:0]    lsu_be;
  logic [31:0]   lsu_lane_data;
  logic [31:0]   lsu_rdata;
  logic [31:0]   lsu_word;
  logic          lsu_err;
  logic          w_commit;

  assign lsu_valid = e1_ok[0] && (e1_dec_q[0].unit == UNIT_LSU);

  od_lsu #(
    .Cfg       (Cfg),
    .tcm_req_t (tcm_req_t),
    .tcm_rsp_t (tcm_rsp_t)
  ) u_lsu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .e1_valid_i       (lsu_valid),
    .e1_store_i       (e1_dec_q[0].mem_store),
    .e1_size_i        (e1_dec_q[0].mem_size),
    .e1_unsigned_i    (e1_dec_q[0].mem_unsigned),
    .e1_base_i        (e1_rs1[0]),
    .e1_imm_i         (e1_dec_q[0].imm),
    .e1_store_data_i  (e1_rs2[0]),
    .e1_hold_other_i  (div_hold),
    .e1_adv_i         (e1_adv),
    .e1_kill_i        (flush_w || e1_kill[0]),
    .e1_hold_o        (lsu_hold),
    .e1_exc_o         (lsu_exc),
    .e1_cause_o       (lsu_cause),
    .e1_addr_o        (lsu_addr),
    .e1_be_o          (lsu_be),
    .e1_lane_data_o   (lsu_lane_data),
    .e2_rdata_o       (lsu_rdata),
    .e2_word_o        (lsu_word),
    .e2_err_o         (lsu_err),
    .w_commit_i       (w_commit),
    .flush_i          (flush_w),
    .sb_empty_o       (sb_empty),
    .sb_full_o        (sb_full),
    .sb_almost_full_o (sb_almost_full),
    .xdtcm_req_o      (xdtcm_req_o),
    .xdtcm_rsp_i      (xdtcm_rsp_i),
    .ydtcm_req_o      (ydtcm_req_o),
    .ydtcm_rsp_i      (ydtcm_rsp_i)
  );

  assign e1_adv = !(div_hold || lsu_hold);

  // ------------------------------------------------------------------------------------------
  // E1 -> E2
  // ------------------------------------------------------------------------------------------
  ex_t e2_d[NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_d
    // The decoded struct carries the fields of every unit; E1 uses those of its own units.
    /* verilator lint_off UNUSEDSIGNAL */
    od_decoded_t d;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        exc;
    logic        mem;
    assign d = e1_dec_q[p];
    assign exc = e1_exc_q[p] || ((p == 0) && lsu_exc);
    assign mem = (p == 0) && lsu_valid && !lsu_exc;

    always_comb begin
      e2_d[p] = '0;
      e2_d[p].pc = d.pc;
      e2_d[p].insn = d.instr;
      e2_d[p].unit = d.unit;
      e2_d[p].load = mem && !d.mem_store;
      e2_d[p].store = mem && d.mem_store;
      e2_d[p].rd_we = !exc && d.rd_we && (d.rd_class == RC_INT) && (d.rd != 5'd0);
      e2_d[p].rd = d.rd;
      e2_d[p].exc = exc;
      e2_d[p].cause = e1_exc_q[p] ? e1_cause_q[p] : lsu_cause;
      e2_d[p].tval = e1_exc_q[p] ? e1_tval_q[p] : lsu_addr;
      e2_d[p].next_pc = next_pc[p];
      e2_d[p].sys_op = d.sys_op;
      e2_d[p].csr_op = d.csr_op;
      e2_d[p].csr_addr = d.csr_addr;
      // CSRRWI/CSRRSI/CSRRCI (funct3[2]) take the rs1 field as a zero-extended immediate.
      e2_d[p].csr_wdata = d.instr[14] ? {27'h0, d.instr[19:15]} : e1_rs1[p];
      e2_d[p].csr_write = (d.csr_op == CSR_RW) || (d.instr[19:15] != 5'd0);
      e2_d[p].rs1_addr = d.rs1_used ? d.rs1 : 5'd0;
      e2_d[p].rs2_addr = d.rs2_used ? d.rs2 : 5'd0;
      e2_d[p].rs1_rdata = d.rs1_used ? e1_rs1[p] : 32'h0;
      e2_d[p].rs2_rdata = d.rs2_used ? e1_rs2[p] : 32'h0;
      e2_d[p].mem_addr = lsu_addr;
      e2_d[p].mem_rmask = (mem && !d.mem_store) ? lsu_be : 4'h0;
      e2_d[p].mem_wmask = (mem && d.mem_store) ? lsu_be : 4'h0;
      e2_d[p].mem_wdata = (mem && d.mem_store) ? lsu_lane_data : 32'h0;
      unique case (d.unit)
        UNIT_ALU:    e2_d[p].result = alu_result[p];
        UNIT_BRANCH: e2_d[p].result = br_link;
        UNIT_DIV:    e2_d[p].result = div_value;
        default:     e2_d[p].result = '0;
      endcase
    end
  end

  logic e2_p1_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= '0;
      e2_p1_older_q <= 1'b0;
    end else begin
      for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
        e2_valid_q[p] <= e1_valid_q[p] && e1_adv && !flush_w && !e1_kill[p];
      end
      if (e1_adv) begin
        e2_p1_older_q <= e1_p1_older_q;
      end
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_e2_regs
    always_ff @(posedge clk_i) begin
      if (e1_adv && e1_valid_q[p]) begin
        e2_q[p] <= e2_d[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2 -> W: load data and its precise fault (pipe 0), MUL result (pipe 1)
  // ------------------------------------------------------------------------------------------
  ex_t w_d[NUM_SLOTS];

  always_comb begin
    w_d[0] = e2_q[0];
    w_d[1] = e2_q[1];
    if (e2_q[0].load) begin
      w_d[0].result = lsu_rdata;
      w_d[0].mem_rdata = lsu_word;
      if (lsu_err) begin
        w_d[0].exc = 1'b1;
        w_d[0].cause = EXC_LOAD_ACCESS;
        w_d[0].tval = e2_q[0].mem_addr;
        w_d[0].rd_we = 1'b0;
        w_d[0].mem_rmask = 4'h0;
      end
    end
    if (e2_q[1].unit == UNIT_MUL) begin
      w_d[1].result = mul_result;
    end
  end

  logic w_p1_older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= '0;
      w_p1_older_q <= 1'b0;
    end else begin
      w_valid_q <= flush_w ? '0 : e2_valid_q;
      w_p1_older_q <= e2_p1_older_q;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_w_regs
    always_ff @(posedge clk_i) begin
      if (e2_valid_q[p]) begin
        w_q[p] <= w_d[p];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: exceptions, retirement, CSRs, trap entry
  // ------------------------------------------------------------------------------------------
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

  assign csr_valid = w_valid_q[0] && (w_q[0].unit == UNIT_CSR) && !w_q[0].exc;

  // Exceptions known only at W: system calls, mret privilege, CSR access.
  always_comb begin
    for (int unsigned p = 0; p < NUM_SLOTS; p++) begin
      w_exc[p] = w_q[p].exc;
      w_cause[p] = w_q[p].cause;
      w_tval[p] = w_q[p].tval;
    end
    if (!w_q[0].exc && (w_q[0].unit == UNIT_SYS)) begin
      unique case (w_q[0].sys_op)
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
          w_tval[0] = w_q[0].insn;
        end
        default: ;
      endcase
    end
    if (csr_illegal) begin
      w_exc[0] = 1'b1;
      w_cause[0] = EXC_ILLEGAL;
      w_tval[0] = w_q[0].insn;
    end
  end

  assign wo = w_p1_older_q;
  assign wy = !w_p1_older_q;
  assign take_older = w_valid_q[wo] && w_exc[wo];
  assign take_younger = w_valid_q[wy] && w_exc[wy] && !take_older;
  assign trap = take_older || take_younger;
  assign trap_pipe = take_older ? wo : wy;

  always_comb begin
    retire = '0;
    trapped = '0;
    retire[wo] = w_valid_q[wo] && !w_exc[wo];
    trapped[wo] = take_older;
    retire[wy] = w_valid_q[wy] && !w_exc[wy] && !take_older;
    trapped[wy] = take_younger;
  end

  assign mret = retire[0] && (w_q[0].unit == UNIT_SYS) && (w_q[0].sys_op == SYS_MRET);
  assign fence_i = retire[0] && (w_q[0].unit == UNIT_SYS) && (w_q[0].sys_op == SYS_FENCE_I);
  assign flush_w = trap || mret || fence_i;
  assign flush_w_pc = trap ? trap_pc : (mret ? mepc : w_q[0].next_pc);
  assign w_commit = retire[0] && w_q[0].store;

  od_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .csr_valid_i   (csr_valid),
    .csr_op_i      (w_q[0].csr_op),
    .csr_addr_i    (w_q[0].csr_addr),
    .csr_wdata_i   (w_q[0].csr_wdata),
    .csr_write_i   (w_q[0].csr_write),
    .csr_rdata_o   (csr_rdata),
    .csr_illegal_o (csr_illegal),
    .trap_i        (trap),
    .trap_irq_i    (1'b0),
    .trap_cause_i  (w_cause[trap_pipe]),
    .trap_tval_i   (w_tval[trap_pipe]),
    .trap_epc_i    (w_q[trap_pipe].pc),
    .mret_i        (mret),
    .trap_pc_o     (trap_pc),
    .mepc_o        (mepc),
    .priv_o        (priv),
    .instret_inc_i (2'(retire[0]) + 2'(retire[1]))
  );

  // Register file writes; the third port is the second destination of the dual X/Y load.
  logic [31:0] w_rd_data[NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_rf_write
    assign w_rd_data[p] = (w_q[p].unit == UNIT_CSR) ? csr_rdata : w_q[p].result;
    assign rf_we[p] = retire[p] && w_q[p].rd_we;
    assign rf_waddr[p] = w_q[p].rd;
    assign rf_wdata[p] = w_rd_data[p];
  end
  assign rf_we[2] = 1'b0;
  assign rf_waddr[2] = '0;
  assign rf_wdata[2] = '0;

  // ------------------------------------------------------------------------------------------
  // Front-end redirect: W has priority over E1 (it is older).
  // ------------------------------------------------------------------------------------------
  always_comb begin
    redirect_o.valid = flush_w || e1_redirect;
    redirect_o.pc = flush_w ? flush_w_pc : e1_redirect_pc;
  end

  assign sleeping_o = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Retirement port
  // ------------------------------------------------------------------------------------------
  od_rvfi_t    rvfi_pipe [NUM_SLOTS];
  od_rvfi_t    rvfi_q    [NUM_SLOTS];
  od_rvfi_t    rvfi_d    [NUM_SLOTS];
  logic [63:0] order_q;
  logic        intr_pending_q;
  logic [1:0]  reported;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_rvfi
    always_comb begin
      rvfi_pipe[p] = '0;
      rvfi_pipe[p].valid = retire[p] || trapped[p];
      rvfi_pipe[p].insn = w_q[p].insn;
      rvfi_pipe[p].trap = trapped[p];
      rvfi_pipe[p].mode = priv;
      rvfi_pipe[p].rs1_addr = w_q[p].rs1_addr;
      rvfi_pipe[p].rs2_addr = w_q[p].rs2_addr;
      rvfi_pipe[p].rs1_rdata = w_q[p].rs1_rdata;
      rvfi_pipe[p].rs2_rdata = w_q[p].rs2_rdata;
      rvfi_pipe[p].pc_rdata = w_q[p].pc;
      if (trapped[p]) begin
        rvfi_pipe[p].pc_wdata = trap_pc;
      end else begin
        rvfi_pipe[p].pc_wdata = ((p == 0) && mret) ? mepc : w_q[p].next_pc;
        if (rf_we[p]) begin
          rvfi_pipe[p].rd_addr = w_q[p].rd;
          rvfi_pipe[p].rd_wdata = w_rd_data[p];
        end
        rvfi_pipe[p].mem_addr = {w_q[p].mem_addr[31:2], 2'b00};
        rvfi_pipe[p].mem_rmask = w_q[p].mem_rmask;
        rvfi_pipe[p].mem_wmask = w_q[p].mem_wmask;
        rvfi_pipe[p].mem_rdata = (w_q[p].mem_rmask != '0) ? w_q[p].mem_rdata : 32'h0;
        rvfi_pipe[p].mem_wdata = w_q[p].mem_wdata;
        if ((w_q[p].mem_rmask == '0) && (w_q[p].mem_wmask == '0)) begin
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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvfi_q[0] <= '0;
      rvfi_q[1] <= '0;
      order_q <= '0;
      intr_pending_q <= 1'b0;
    end else begin
      rvfi_q[0] <= rvfi_d[0];
      rvfi_q[1] <= rvfi_d[1];
      order_q <= order_q + 64'(reported);
      if (trap) begin
        intr_pending_q <= 1'b1;
      end else if (reported != 2'd0) begin
        intr_pending_q <= 1'b0;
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
  // The issue count never exceeds what the align unit presents.
  a_issue_le_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (issue_count_o <= 2'(instr_i[0].valid) + 2'(instr_i[1].valid)));
  // Nothing issues in a redirect cycle.
  a_no_issue_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!redirect_o.valid || (issue_count_o == 2'd0)));
  // Only pipe 0 holds instructions that may trap at W.
  a_pipe1_no_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_valid_q[1] && w_exc[1])));
  // A lone instruction in a stage sits in the pipe its order bit names.
  a_e1_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_q == 2'b10) || e1_p1_older_q));
  a_w_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(w_valid_q == 2'b10) || w_p1_older_q));
  // The divider runs only for the DIV in E1.
  a_div_busy_in_e1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!div_busy || div_in_e1 || flush_w));
  // Pipe 1 never holds a store, so allocation and branch resolution never share a cycle.
  a_store_pipe0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(e1_valid_q[1] && (e1_dec_q[1].unit inside {UNIT_LSU, UNIT_BRANCH, UNIT_CSR,
                                                  UNIT_SYS}))));
  // Retirement in program order with consecutive order numbers.
  a_rvfi_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rvfi_o[1].valid || rvfi_o[0].valid));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
