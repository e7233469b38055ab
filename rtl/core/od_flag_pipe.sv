// od_flag_pipe: the branch file of the DSP extension in the pipeline: the architectural
// flags (od_branch_file), their forwarding to E1, the predicate of each E1 instruction and
// the compares, flag logic and FGET of both pipes.
//
// E1: the static flags an E1 instruction sees are the architectural ones overlaid by the
// writes of the W and then the E2 instructions, each stage in program order. The dynamic
// flags it sees are those of its flag register (e1_freg_*): for a GPR the architectural ones
// overlaid by the last W, then E2, producer of that register, whose Z and N are formed from
// the forwarded value (the values od_fwd forwards) and whose V travels in its flag write; for
// an accumulator the architectural ones overlaid by a W MAC-unit write. Producers whose value
// is not final in E2 (loads, MUL, MAC unit, CSR, FPU) keep their readers out of E1 through the
// scoreboard, as for the register itself; two instructions of one stage never write one
// register. e1_enable_o: the predicate is true (od_pred_eval); e1_flag_o: the static flag
// value of a compare, a flag operation or FGET, e1_lmask_o the lane mask of CMPL
// (od_flag_alu); e1_mask_o: the lane mask f4..f7 seen in E1 (SEL.B).
// W: the register-file write ports (x_*) set Z, N, V of their registers; the flag writes of
// the retiring instructions (w_wr_i, qualified by w_retire_i) update the accumulator and
// static flags in program order; SV collects every V. The CSR port (DSPFLAGS, DSPXV, DSPSTAT)
// reads the registered state and writes at the end of the cycle.
// Combinational E1 outputs; one cycle from a W write to the architectural outputs.
module od_flag_pipe
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // E1 instructions of both pipes
  input  logic [NUM_SLOTS-1:0] e1_live_i,          // valid with no exception (assertions only)
  input  od_pred_e    e1_pred_i      [NUM_SLOTS],
  input  od_dsp_op_t  e1_op_i        [NUM_SLOTS],
  input  logic [31:0] e1_a_i         [NUM_SLOTS],  // rs1, forwarded
  input  logic [31:0] e1_b_i         [NUM_SLOTS],  // rs2 or the CMPI immediate
  input  logic [4:0]  e1_rs1_field_i [NUM_SLOTS],
  input  logic [4:0]  e1_rs2_field_i [NUM_SLOTS],
  input  logic        e1_freg_acc_i  [NUM_SLOTS],  // flag register: accumulator
  input  logic [4:0]  e1_freg_i      [NUM_SLOTS],  // ... its index
  output logic        e1_enable_o    [NUM_SLOTS],
  output logic        e1_flag_o      [NUM_SLOTS],
  output logic [3:0]  e1_lmask_o     [NUM_SLOTS],
  output logic [3:0]  e1_mask_o,
  // producers in E2 and W (as forwarded by od_fwd) and their flag writes, valid entries only
  input  logic [NUM_SLOTS-1:0] e2_valid_i,
  input  od_ex_t      e2_i           [NUM_SLOTS],
  input  od_flag_wr_t e2_wr_i        [NUM_SLOTS],
  input  logic        e2_p1_older_i,
  input  logic [NUM_SLOTS-1:0] w_valid_i,
  input  od_ex_t      w_i            [NUM_SLOTS],
  input  logic [31:0] w_result_i     [NUM_SLOTS],  // W results offered to forwarding
  input  od_flag_wr_t w_wr_i         [NUM_SLOTS],
  input  logic        w_p1_older_i,
  input  logic        w_retire_i     [NUM_SLOTS],
  // integer register writes: W ports in od_core_pkg order, and the debugger's
  input  logic        x_we_i         [W_RF_PORTS],
  input  logic [4:0]  x_waddr_i      [W_RF_PORTS],
  input  logic [31:0] x_wdata_i      [W_RF_PORTS],
  input  logic        dbg_we_i,
  input  logic [4:0]  dbg_waddr_i,
  input  logic [31:0] dbg_wdata_i,
  // CSR port (W)
  input  logic        csr_flags_we_i,
  input  logic        csr_xv_we_i,
  input  logic        csr_stat_we_i,
  input  logic [31:0] csr_wdata_i,
  output logic [31:0] csr_flags_rdata_o,
  output logic [31:0] csr_xv_rdata_o,
  output logic [31:0] csr_stat_rdata_o,
  // shadow stack: the architectural state of a frame; restore at the end of the cycle
  output od_bf_save_t saved_o,
  input  logic        restore_i,
  input  od_bf_save_t restore_data_i
);

  // ------------------------------------------------------------------------------------------
  // Architectural flags
  // ------------------------------------------------------------------------------------------
  logic [NUM_SFLAGS-1:0] arch_sflags;
  logic [31:0]           arch_xz;
  logic [31:0]           arch_xn;
  logic [31:0]           arch_xv;
  logic [NUM_ACC-1:0]    arch_az;
  logic [NUM_ACC-1:0]    arch_an;
  logic [NUM_ACC-1:0]    arch_av;
  logic                  x_v [W_RF_PORTS];
  logic                  w_acc_we [NUM_SLOTS];
  logic [1:0]            w_acc_idx [NUM_SLOTS];
  logic                  w_acc_z [NUM_SLOTS];
  logic                  w_acc_n [NUM_SLOTS];
  logic                  w_acc_v [NUM_SLOTS];
  logic                  w_sflag_we [NUM_SLOTS];
  logic [2:0]            w_sflag_idx [NUM_SLOTS];
  logic                  w_sflag_val [NUM_SLOTS];
  logic                  w_lmask_we [NUM_SLOTS];
  logic [3:0]            w_lmask [NUM_SLOTS];

  // V of an integer write: the slot's saturation for rd; the second destination of a dual
  // load writes V = 0.
  for (genvar q = 0; q < W_RF_PORTS; q++) begin : gen_x_v
    if (q < NUM_SLOTS) begin : gen_slot
      assign x_v[q] = w_wr_i[q].v;
    end else begin : gen_other
      assign x_v[q] = 1'b0;
    end
  end

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_w_port
    assign w_acc_we[p] = w_retire_i[p] && w_wr_i[p].acc_we;
    assign w_acc_idx[p] = w_wr_i[p].acc_idx;
    assign w_acc_z[p] = w_wr_i[p].z;
    assign w_acc_n[p] = w_wr_i[p].n;
    assign w_acc_v[p] = w_wr_i[p].v;
    assign w_sflag_we[p] = w_retire_i[p] && w_wr_i[p].sflag_we;
    assign w_sflag_idx[p] = w_wr_i[p].sflag_idx;
    assign w_sflag_val[p] = w_wr_i[p].sflag_val;
    assign w_lmask_we[p] = w_retire_i[p] && w_wr_i[p].lmask_we;
    assign w_lmask[p] = w_wr_i[p].lmask;
  end

  od_branch_file #(
    .NumXPorts(W_RF_PORTS)
  ) u_branch_file (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .x_we_i            (x_we_i),
    .x_waddr_i         (x_waddr_i),
    .x_wdata_i         (x_wdata_i),
    .x_v_i             (x_v),
    .dbg_we_i          (dbg_we_i),
    .dbg_waddr_i       (dbg_waddr_i),
    .dbg_wdata_i       (dbg_wdata_i),
    .w_older_slot_i    (w_p1_older_i),
    .w_acc_we_i        (w_acc_we),
    .w_acc_idx_i       (w_acc_idx),
    .w_acc_z_i         (w_acc_z),
    .w_acc_n_i         (w_acc_n),
    .w_acc_v_i         (w_acc_v),
    .w_sflag_we_i      (w_sflag_we),
    .w_sflag_idx_i     (w_sflag_idx),
    .w_sflag_data_i    (w_sflag_val),
    .w_lmask_we_i      (w_lmask_we),
    .w_lmask_i         (w_lmask),
    .csr_flags_we_i    (csr_flags_we_i),
    .csr_xv_we_i       (csr_xv_we_i),
    .csr_stat_we_i     (csr_stat_we_i),
    .csr_wdata_i       (csr_wdata_i),
    .csr_flags_rdata_o (csr_flags_rdata_o),
    .csr_xv_rdata_o    (csr_xv_rdata_o),
    .csr_stat_rdata_o  (csr_stat_rdata_o),
    .sflags_o          (arch_sflags),
    .xz_o              (arch_xz),
    .xn_o              (arch_xn),
    .xv_o              (arch_xv),
    .az_o              (arch_az),
    .an_o              (arch_an),
    .av_o              (arch_av),
    .aflags_o          (saved_o.aflags),
    .sv_o              (saved_o.sv),
    .restore_i         (restore_i),
    .restore_sflags_i  (restore_data_i.sflags),
    .restore_aflags_i  (restore_data_i.aflags),
    .restore_sv_i      (restore_data_i.sv),
    .restore_xv_i      (restore_data_i.xv)
  );

  assign saved_o.sflags = arch_sflags;
  assign saved_o.xv = arch_xv[31:1];

  // ------------------------------------------------------------------------------------------
  // Static flags: architectural, then W (older, younger), then E2 (older, younger)
  // ------------------------------------------------------------------------------------------
  logic [NUM_SFLAGS-1:0] fwd_sflags;
  od_flag_wr_t           chain [4];

  assign chain[0] = w_wr_i[w_p1_older_i];
  assign chain[1] = w_wr_i[!w_p1_older_i];
  assign chain[2] = e2_wr_i[e2_p1_older_i];
  assign chain[3] = e2_wr_i[!e2_p1_older_i];

  always_comb begin
    fwd_sflags = arch_sflags;
    for (int unsigned k = 0; k < 4; k++) begin
      if (chain[k].sflag_we) begin
        fwd_sflags[chain[k].sflag_idx] = chain[k].sflag_val;
      end
      if (chain[k].lmask_we) begin
        fwd_sflags[7:4] = chain[k].lmask;
      end
    end
  end

  assign e1_mask_o = fwd_sflags[7:4];

  // ------------------------------------------------------------------------------------------
  // Dynamic flags of the integer producers in W and E2: Z and N of the forwarded values, each
  // formed once for both pipes from flops (W register results, E2 register results)
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NumSrc = 2 * NUM_SLOTS + 1;  // W slots, W second destination, E2

  logic              src_hit_we [NumSrc];
  logic [4:0]        src_rd     [NumSrc];
  logic              src_z      [NumSrc];
  logic              src_n      [NumSrc];
  logic              src_v      [NumSrc];

  // In increasing priority: W (program order inside a stage does not matter, the two
  // instructions of a stage never write one register), then E2.
  for (genvar q = 0; q < NUM_SLOTS; q++) begin : gen_src
    assign src_hit_we[q] = w_valid_i[q] && w_i[q].rd_we;
    assign src_rd[q] = w_i[q].rd;
    assign src_z[q] = (w_result_i[q] == '0);
    assign src_n[q] = w_result_i[q][31];
    assign src_v[q] = w_wr_i[q].v;
    assign src_hit_we[NUM_SLOTS+1+q] = e2_valid_i[q] && e2_i[q].rd_we;
    assign src_rd[NUM_SLOTS+1+q] = e2_i[q].rd;
    assign src_z[NUM_SLOTS+1+q] = (e2_i[q].result == '0);
    assign src_n[NUM_SLOTS+1+q] = e2_i[q].result[31];
    assign src_v[NUM_SLOTS+1+q] = e2_wr_i[q].v;
  end

  // The second destination of a dual load (pipe 0): a load, V = 0.
  assign src_hit_we[NUM_SLOTS] = w_valid_i[0] && w_i[0].rd2_we;
  assign src_rd[NUM_SLOTS] = w_i[0].rd2;
  assign src_z[NUM_SLOTS] = (w_i[0].result2 == '0);
  assign src_n[NUM_SLOTS] = w_i[0].result2[31];
  assign src_v[NUM_SLOTS] = 1'b0;

  // ------------------------------------------------------------------------------------------
  // Predicates, flag operations and FGET of both pipes
  // ------------------------------------------------------------------------------------------
  logic fwd_z [NUM_SLOTS];
  logic fwd_n [NUM_SLOTS];
  logic fwd_v [NUM_SLOTS];

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_pipe
    logic [1:0] acc;
    assign acc = e1_freg_i[p][1:0];

    always_comb begin
      if (e1_freg_acc_i[p]) begin
        fwd_z[p] = arch_az[acc];
        fwd_n[p] = arch_an[acc];
        fwd_v[p] = arch_av[acc];
        for (int unsigned q = 0; q < NUM_SLOTS; q++) begin
          if (w_wr_i[q].acc_we && (w_wr_i[q].acc_idx == acc)) begin
            fwd_z[p] = w_wr_i[q].z;
            fwd_n[p] = w_wr_i[q].n;
            fwd_v[p] = w_wr_i[q].v;
          end
        end
      end else begin
        fwd_z[p] = arch_xz[e1_freg_i[p]];
        fwd_n[p] = arch_xn[e1_freg_i[p]];
        fwd_v[p] = arch_xv[e1_freg_i[p]];
        for (int unsigned q = 0; q < NumSrc; q++) begin
          if (src_hit_we[q] && (src_rd[q] == e1_freg_i[p])) begin
            fwd_z[p] = src_z[q];
            fwd_n[p] = src_n[q];
            fwd_v[p] = src_v[q];
          end
        end
      end
    end

    od_pred_eval u_pred_eval (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .pred_i   (e1_pred_i[p]),
      .sflags_i (fwd_sflags),
      .z_i      (fwd_z[p]),
      .n_i      (fwd_n[p]),
      .v_i      (fwd_v[p]),
      .enable_o (e1_enable_o[p])
    );

    od_flag_alu u_flag_alu (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .op_i        (e1_op_i[p]),
      .a_i         (e1_a_i[p]),
      .b_i         (e1_b_i[p]),
      .rs1_field_i (e1_rs1_field_i[p]),
      .rs2_field_i (e1_rs2_field_i[p]),
      .sflags_i    (fwd_sflags),
      .z_i         (fwd_z[p]),
      .n_i         (fwd_n[p]),
      .v_i         (fwd_v[p]),
      .flag_o      (e1_flag_o[p]),
      .lmask_o     (e1_lmask_o[p])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Two instructions of one stage never write the same static flag.
  a_w_sflag_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_sflag_we[0] && w_sflag_we[1]) || (w_sflag_idx[0] != w_sflag_idx[1])));
  // The flags of an accumulator are read only when no MAC-unit write of it is in E2 (its
  // flags are formed at W): the scoreboard holds the reader in D while the writer is in E1.
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_acc_check
    for (genvar q = 0; q < NUM_SLOTS; q++) begin : gen_src
      a_acc_flags_final :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!(e1_live_i[p] && e1_freg_acc_i[p] && (e1_pred_i[p] >= PRED_Z) &&
           (e1_pred_i[p] <= PRED_NV) &&
           e2_wr_i[q].acc_we && (e2_wr_i[q].acc_idx == e1_freg_i[p][1:0]))));
    end
  end
  // Forwarded flags are known.
  a_fwd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {fwd_sflags, fwd_z[0], fwd_n[0], fwd_v[0], fwd_z[1], fwd_n[1], fwd_v[1]}
  )));
  /* verilator lint_on SYNCASYNCNET */
`else
  logic unused_live;
  assign unused_live = ^e1_live_i;
`endif

endmodule
