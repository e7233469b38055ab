// od_flag_pipe: the branch file of the DSP extension in the pipeline: the architectural
// flags (od_branch_file), their forwarding to E1, the predicate of each E1 instruction and
// the compares and flag logic of both pipes.
//
// E1: the flags an E1 instruction sees are the architectural ones overlaid by the writes of
// the instructions in W and then in E2, each stage in program order (the younger write
// wins): a flag written by a compare, a flag operation or a SIMD instruction in E1 is usable
// by the predicate of the next instruction with no stall. Writes known only at W (MAC unit,
// pointer loads) reach E2 without their values; the scoreboard keeps flag readers out of E1
// while such a writer is in E1, so an E2 entry is only used when its values are final.
// e1_enable_o: the predicate of the instruction is true (od_pred_eval); e1_flag_o: the value
// of a compare or flag operation for f[rd] (od_flag_alu).
// W: the writes of the retiring instructions (w_wr_i, qualified by w_retire_i) update the
// branch file at the end of the cycle in program order; SV collects every V. The CSR port
// (DSPFLAGS, DSPSTAT) reads the registered state and writes at the end of the cycle.
// Combinational E1 outputs; one cycle from a W write to the architectural outputs.
module od_flag_pipe
  import od_pkg::*;
  import od_core_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // E1 instructions of both pipes
  input  od_pred_e    e1_pred_i      [NUM_SLOTS],
  input  od_dsp_op_t  e1_op_i        [NUM_SLOTS],
  input  logic [31:0] e1_a_i         [NUM_SLOTS],  // rs1, forwarded
  input  logic [31:0] e1_b_i         [NUM_SLOTS],  // rs2 or the CMPI immediate
  input  logic [4:0]  e1_rs1_field_i [NUM_SLOTS],
  input  logic [4:0]  e1_rs2_field_i [NUM_SLOTS],
  output logic        e1_enable_o    [NUM_SLOTS],
  output logic        e1_flag_o      [NUM_SLOTS],
  // writes in flight: E2 and W of both pipes, valid entries only
  input  od_flag_wr_t e2_wr_i        [NUM_SLOTS],
  input  logic        e2_p1_older_i,
  input  od_flag_wr_t w_wr_i         [NUM_SLOTS],
  input  logic        w_p1_older_i,
  input  logic        w_retire_i     [NUM_SLOTS],
  // CSR port (W)
  input  logic        csr_flags_we_i,
  input  logic        csr_stat_we_i,
  input  logic [31:0] csr_wdata_i,
  output logic [31:0] csr_flags_rdata_o,
  output logic [31:0] csr_stat_rdata_o,
  // shadow stack: architectural {SV, V, N, Z, f7..f0}; restore at the end of the cycle
  output logic [NUM_SFLAGS+3:0] saved_o,
  input  logic                  restore_i,
  input  logic [NUM_SFLAGS+3:0] restore_data_i
);

  // ------------------------------------------------------------------------------------------
  // Architectural flags
  // ------------------------------------------------------------------------------------------
  logic [NUM_SFLAGS-1:0] arch_sflags;
  logic                  arch_z;
  logic                  arch_n;
  logic                  arch_v;
  logic                  w_sflag_we [NUM_SLOTS];
  logic [2:0]            w_sflag_idx [NUM_SLOTS];
  logic                  w_sflag_val [NUM_SLOTS];
  logic                  w_dflags_we [NUM_SLOTS];
  logic                  w_z [NUM_SLOTS];
  logic                  w_n [NUM_SLOTS];
  logic                  w_v [NUM_SLOTS];
  logic [NUM_SFLAGS+3:0] saved_flags;
  logic [NUM_SFLAGS+3:0] restore_data;
  logic                  arch_sv;

  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_w_port
    assign w_sflag_we[p] = w_retire_i[p] && w_wr_i[p].sflag_we;
    assign w_sflag_idx[p] = w_wr_i[p].sflag_idx;
    assign w_sflag_val[p] = w_wr_i[p].sflag_val;
    assign w_dflags_we[p] = w_retire_i[p] && w_wr_i[p].dflags_we;
    assign w_z[p] = w_wr_i[p].z;
    assign w_n[p] = w_wr_i[p].n;
    assign w_v[p] = w_wr_i[p].v;
  end

  assign restore_data = restore_data_i;

  od_branch_file u_branch_file (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .w_older_slot_i    (w_p1_older_i),
    .w_sflag_we_i      (w_sflag_we),
    .w_sflag_idx_i     (w_sflag_idx),
    .w_sflag_data_i    (w_sflag_val),
    .w_dflags_we_i     (w_dflags_we),
    .w_z_i             (w_z),
    .w_n_i             (w_n),
    .w_v_i             (w_v),
    .csr_flags_we_i    (csr_flags_we_i),
    .csr_flags_wdata_i (csr_wdata_i),
    .csr_stat_we_i     (csr_stat_we_i),
    .csr_stat_wdata_i  (csr_wdata_i),
    .csr_flags_rdata_o (csr_flags_rdata_o),
    .csr_stat_rdata_o  (csr_stat_rdata_o),
    .sflags_o          (arch_sflags),
    .z_o               (arch_z),
    .n_o               (arch_n),
    .v_o               (arch_v),
    .sv_o              (arch_sv),
    .flags_o           (saved_flags),
    .restore_i         (restore_i),
    .restore_data_i    (restore_data)
  );

  // ------------------------------------------------------------------------------------------
  // Forwarding: architectural, then W (older, younger), then E2 (older, younger)
  // ------------------------------------------------------------------------------------------
  logic [NUM_SFLAGS-1:0] fwd_sflags;
  logic                  fwd_z;
  logic                  fwd_n;
  logic                  fwd_v;
  od_flag_wr_t           chain [4];

  assign chain[0] = w_wr_i[w_p1_older_i];
  assign chain[1] = w_wr_i[!w_p1_older_i];
  assign chain[2] = e2_wr_i[e2_p1_older_i];
  assign chain[3] = e2_wr_i[!e2_p1_older_i];

  always_comb begin
    fwd_sflags = arch_sflags;
    fwd_z = arch_z;
    fwd_n = arch_n;
    fwd_v = arch_v;
    for (int unsigned k = 0; k < 4; k++) begin
      if (chain[k].sflag_we) begin
        fwd_sflags[chain[k].sflag_idx] = chain[k].sflag_val;
      end
      if (chain[k].dflags_we) begin
        fwd_z = chain[k].z;
        fwd_n = chain[k].n;
        fwd_v = chain[k].v;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Predicates and flag operations of both pipes
  // ------------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_SLOTS; p++) begin : gen_pipe
    od_pred_eval u_pred_eval (
      .pred_i   (e1_pred_i[p]),
      .sflags_i (fwd_sflags),
      .z_i      (fwd_z),
      .n_i      (fwd_n),
      .v_i      (fwd_v),
      .enable_o (e1_enable_o[p])
    );

    od_flag_alu u_flag_alu (
      .op_i        (e1_op_i[p]),
      .a_i         (e1_a_i[p]),
      .b_i         (e1_b_i[p]),
      .rs1_field_i (e1_rs1_field_i[p]),
      .rs2_field_i (e1_rs2_field_i[p]),
      .sflags_i    (fwd_sflags),
      .flag_o      (e1_flag_o[p])
    );
  end

  // SV reaches the CSR port and the shadow stack through saved_flags.
  assign saved_o = saved_flags;
  logic unused_sv;
  assign unused_sv = arch_sv;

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
  // Forwarded flags are known.
  a_fwd_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {fwd_sflags, fwd_z, fwd_n, fwd_v}
  )));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
