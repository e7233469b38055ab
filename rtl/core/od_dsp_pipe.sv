// od_dsp_pipe: the DSP-extension datapath of pipe 1: the packed SIMD and saturating ALU and
// the MAC unit with its accumulator file.
//
// SIMD (custom-1): combinational in E1 on the forwarded operands, like the ALU; the result
// and its saturation flag go into the E2 register of the pipe.
// MAC (custom-0): e1_mac_i marks a MAC-unit instruction in E1 whose predicate is true and that
// is not squashed; it enters od_mac when E1 advances (e1_adv_i). E1 forms the products, E2
// accumulates (forwarding from W for back-to-back operations on one accumulator), W commits
// the accumulator at the end of the cycle. E2 and W always advance with the pipeline; a flush
// at W squashes the op in E2 (flush_i) and the op in W unless it retires (w_retire_i).
// ACC.EXT delivers its GPR result in W (w_gpr_o): a dependent instruction one cycle later
// stalls once. w_z_o, w_n_o, w_v_o are the dynamic flags of the op in W.
module od_dsp_pipe
  import od_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  // E1: instruction of pipe 1
  input  logic             e1_mac_i,
  input  od_dsp_op_t       e1_op_i,
  input  logic [1:0]       e1_acc_dst_i,
  input  logic [1:0]       e1_acc_src_i,
  input  logic [4:0]       e1_rs1_field_i,
  input  logic [4:0]       e1_rs2_field_i,
  input  logic [31:0]      e1_a_i,
  input  logic [31:0]      e1_b_i,
  input  logic [3:0]       e1_lmask_i,     // lane mask f4..f7 seen in E1 (SEL.B)
  input  logic             e1_adv_i,
  output logic [31:0]      e1_simd_result_o,
  output logic             e1_simd_sat_o,
  // pipeline control
  input  logic             flush_i,        // flush at W: squash the op in E2
  input  logic             w_valid_i,      // pipe 1 holds an instruction in W
  input  logic             w_retire_i,     // it retires
  // W: MAC results
  output logic [31:0]      w_gpr_o,
  output logic             w_z_o,
  output logic             w_n_o,
  output logic             w_v_o,
  // architectural accumulators; restore (shadow stack) at the end of the cycle
  output logic [ACC_W-1:0] acc_o [NUM_ACC],
  input  logic             acc_restore_i,
  input  logic [ACC_W-1:0] acc_restore_data_i [NUM_ACC]
);

  // ------------------------------------------------------------------------------------------
  // SIMD ALU
  // ------------------------------------------------------------------------------------------
  od_simd_alu u_simd_alu (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .op_i     (e1_op_i),
    .a_i      (e1_a_i),
    .b_i      (e1_b_i),
    .imm_i    (e1_rs2_field_i),
    .lmask_i  (e1_lmask_i),
    .result_o (e1_simd_result_o),
    .sat_o    (e1_simd_sat_o)
  );

  // ------------------------------------------------------------------------------------------
  // MAC unit
  // ------------------------------------------------------------------------------------------
  logic             w_kill;
  logic             w_gpr_valid;
  logic             w_acc_we;
  logic [ACC_W-1:0] restore_data [NUM_ACC];

  // The W op is killed when its instruction does not retire; that is a flush, which also
  // squashes the op in E2.
  assign w_kill = w_valid_i && !w_retire_i;

  for (genvar i = 0; i < NUM_ACC; i++) begin : gen_restore
    assign restore_data[i] = acc_restore_data_i[i];
  end

  od_mac u_mac (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .e1_valid_i         (e1_mac_i),
    .e1_op_i            (e1_op_i),
    .e1_acc_dst_i       (e1_acc_dst_i),
    .e1_acc_src_i       (e1_acc_src_i),
    .e1_rs1_field_i     (e1_rs1_field_i),
    .e1_rs2_field_i     (e1_rs2_field_i),
    .e1_a_i             (e1_a_i),
    .e1_b_i             (e1_b_i),
    .e1_en_i            (e1_adv_i),
    .e2_en_i            (1'b1),
    .e2_kill_i          (flush_i),
    .w_kill_i           (w_kill),
    .w_gpr_valid_o      (w_gpr_valid),
    .w_gpr_result_o     (w_gpr_o),
    .w_acc_we_o         (w_acc_we),
    .w_z_o              (w_z_o),
    .w_n_o              (w_n_o),
    .w_v_o              (w_v_o),
    .acc_o              (acc_o),
    .acc_restore_i      (acc_restore_i),
    .acc_restore_data_i (restore_data)
  );

  // The commit strobes are observed by the assertions only.
  logic unused_w;
  assign unused_w = ^{w_gpr_valid, w_acc_we};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A MAC result in W belongs to the pipe-1 instruction in W.
  a_mac_w_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_gpr_valid || w_acc_we) || w_valid_i));
  // A MAC op never enters E1 during a flush.
  a_no_entry_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(e1_mac_i && flush_i)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
