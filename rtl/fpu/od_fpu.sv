// od_fpu: IEEE 754 binary32 floating-point unit of the F extension (slot 1).
//
// Every operation passes E1, E2 and W; the result is presented in W (out_valid_o), one per
// cycle, in issue order. An operation leaves E1 at the end of a cycle with in_valid_i,
// in_ready_o, !stall_i and no kill. Pipelined (all but FDIV.S/FSQRT.S): in E1 in cycle t,
// result in t+2 (latency 3): FADD FSUB FMUL, the fused FMADD FMSUB FNMSUB FNMADD (one
// rounding), FCVT.S.W[U], FCVT.W[U].S, FSGNJ* FMIN FMAX FEQ FLT FLE FCLASS FMV.X.W FMV.W.X.
// FDIV.S, FSQRT.S: held in E1 for 28 cycles t..t+27 (set-up, 26 iterations, hand-over),
// in_ready_o low in t..t+26 and high in t+27; result in t+29.
// Handshake: in_valid_i stays high with the same operation and operands while in_ready_o is
// low (combinationally from in_valid_i and op_i). stall_i holds the pipelined stages and the
// result in W; an iterating FDIV.S/FSQRT.S keeps iterating under stall_i, only its hand-over
// out of E1 waits for a cycle without stall_i. kill_i squashes E1, E2 and W at the end of the
// cycle (out_valid_o of that cycle is still shown: the core discards it); kill_e1_i squashes
// only E1. A killed operation never produces a result; a killed FDIV.S/FSQRT.S goes on in
// od_fpu_divsqrt, whose result its replay takes (divsqrt_retire_i: one retires at W). rm_i
// is the resolved rounding mode (0..4), held with the operation. out_fflags_o: NV DZ OF UF NX
// of the result in W (accrued by the core);
// out_int_o: the result goes to an integer register.
module od_fpu
  import od_pkg::*;
  import od_fpu_pkg::*;
(
  input  logic        clk_i,
  // rst_ni resets the control state asynchronously and also disables the assertions.
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // E1 issue
  input  logic        in_valid_i,   // an FPU operation is in E1 this cycle
  output logic        in_ready_o,   // low while FDIV.S/FSQRT.S iterate in E1
  input  od_fpu_op_e  op_i,
  input  logic [2:0]  rm_i,         // resolved rounding mode (the core replaces 7 by frm)
  input  logic [31:0] a_i,          // rs1 (FP bit pattern, or integer rs1 for FCVT.S.W[U], FMV.W.X)
  input  logic [31:0] b_i,          // rs2
  input  logic [31:0] c_i,          // rs3
  // pipeline control
  input  logic        kill_i,       // squash everything in flight (flush, trap)
  input  logic        kill_e1_i,    // squash the operation in E1 only (interrupt injection)
  input  logic        stall_i,      // hold every stage (W could not accept)
  input  logic        divsqrt_retire_i,  // an FDIV.S or FSQRT.S retires at W
  // W result (in issue order)
  output logic        out_valid_o,
  output logic [31:0] out_result_o,
  output logic [4:0]  out_fflags_o,
  output logic        out_int_o     // result goes to an integer register
);

  // ------------------------------------------------------------------------------------------
  // E1: operation classes
  // ------------------------------------------------------------------------------------------
  logic is_divsqrt;
  logic is_fma;
  logic is_i2f;
  logic is_f2i;
  logic is_int;

  assign is_divsqrt = (op_i == FPU_DIV) || (op_i == FPU_SQRT);
  assign is_fma = (op_i == FPU_ADD) || (op_i == FPU_SUB) || (op_i == FPU_MUL) ||
                  (op_i == FPU_MADD) || (op_i == FPU_MSUB) || (op_i == FPU_NMSUB) ||
                  (op_i == FPU_NMADD);
  assign is_i2f = (op_i == FPU_CVT_S_W) || (op_i == FPU_CVT_S_WU);
  assign is_f2i = (op_i == FPU_CVT_W_S) || (op_i == FPU_CVT_WU_S);
  assign is_int = (op_i == FPU_EQ) || (op_i == FPU_LT) || (op_i == FPU_LE) ||
                  (op_i == FPU_CLASS) || (op_i == FPU_MV_X_W) || is_f2i;

  od_fpu_rm_e rm;
  assign rm = od_fpu_rm_e'(rm_i);

  // ------------------------------------------------------------------------------------------
  // Pipeline control: E1 -> E2 -> W valid bits
  // ------------------------------------------------------------------------------------------
  logic ds_done;
  logic e1_fire;
  logic e2_valid_q;
  logic e2_valid_d;
  logic w_valid_q;
  logic w_valid_d;
  logic e2_fire;

  assign in_ready_o = !(in_valid_i && is_divsqrt) || ds_done;
  assign e1_fire = in_valid_i && in_ready_o && !stall_i && !kill_i && !kill_e1_i;
  assign e2_fire = e2_valid_q && !stall_i;

  always_comb begin
    e2_valid_d = e2_valid_q;
    w_valid_d = w_valid_q;
    if (kill_i) begin
      e2_valid_d = 1'b0;
      w_valid_d = 1'b0;
    end else if (!stall_i) begin
      e2_valid_d = e1_fire;
      w_valid_d = e2_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      w_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e2_valid_d;
      w_valid_q <= w_valid_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1: operations without rounding
  // ------------------------------------------------------------------------------------------
  logic [31:0] misc_result;
  logic        misc_nv;

  od_fpu_misc u_misc (
    .op_i    (op_i),
    .a_i     (a_i),
    .b_i     (b_i),
    .result_o(misc_result),
    .nv_o    (misc_nv)
  );

  // ------------------------------------------------------------------------------------------
  // E1: iterative divide and square root
  // ------------------------------------------------------------------------------------------
  logic               ds_busy;
  logic [SUM_W-1:0]   ds_sum;
  logic [ETOP_W-1:0]  ds_etop;
  logic               ds_sign;
  logic               ds_spec_valid;
  logic [31:0]        ds_spec_result;
  logic [4:0]         ds_spec_flags;

  od_fpu_divsqrt u_divsqrt (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_i      (in_valid_i && is_divsqrt),
    .sqrt_i       (op_i == FPU_SQRT),
    .a_i          (a_i),
    .b_i          (b_i),
    .kill_i       (kill_i || kill_e1_i),
    .leave_i      (e1_fire && is_divsqrt),
    .retire_i     (divsqrt_retire_i),
    .busy_o       (ds_busy),
    .done_o       (ds_done),
    .sum_o        (ds_sum),
    .etop_o       (ds_etop),
    .sign_o       (ds_sign),
    .spec_valid_o (ds_spec_valid),
    .spec_result_o(ds_spec_result),
    .spec_flags_o (ds_spec_flags)
  );

  // ------------------------------------------------------------------------------------------
  // E1: integer to binary32 conversion window (the magnitude at the top: etop = 127 + 31)
  // ------------------------------------------------------------------------------------------
  localparam logic [ETOP_W-1:0] I2fEtop = ETOP_W'(F32_BIAS + 31);

  logic        i2f_neg;
  logic [31:0] i2f_mag;

  assign i2f_neg = (op_i == FPU_CVT_S_W) && a_i[31];
  assign i2f_mag = i2f_neg ? (~a_i + 32'd1) : a_i;

  logic              inject;
  logic [SUM_W-1:0]  inj_sum;
  logic [ETOP_W-1:0] inj_etop;
  logic              inj_sign;

  assign inject = is_i2f || is_divsqrt;
  assign inj_sum = is_divsqrt ? ds_sum : {i2f_mag, {(SUM_W - 32) {1'b0}}};
  assign inj_etop = is_divsqrt ? ds_etop : I2fEtop;
  assign inj_sign = is_divsqrt ? ds_sign : i2f_neg;

  // ------------------------------------------------------------------------------------------
  // E1 and E2: multiply-add datapath (also carries the injected windows)
  // ------------------------------------------------------------------------------------------
  logic               fma_spec_valid;
  logic [31:0]        fma_spec_result;
  logic [4:0]         fma_spec_flags;
  logic [SUM_W-1:0]   e2_sum;
  logic [SHIFT_W-1:0] e2_shift;
  logic               e2_limited;
  logic [ETOP_W-1:0]  e2_etop;
  logic               e2_sign;
  logic               e2_zero_sign;
  od_fpu_rm_e         e2_rm_q;

  od_fpu_fma u_fma (
    .clk_i        (clk_i),
    .en_i         (e1_fire),
    .op_i         (op_i),
    .a_i          (a_i),
    .b_i          (b_i),
    .c_i          (c_i),
    .inject_i     (inject),
    .inj_sum_i    (inj_sum),
    .inj_etop_i   (inj_etop),
    .inj_sign_i   (inj_sign),
    .spec_valid_o (fma_spec_valid),
    .spec_result_o(fma_spec_result),
    .spec_flags_o (fma_spec_flags),
    .e2_rdn_i     (e2_rm_q == RM_RDN),
    .sum_o        (e2_sum),
    .shift_o      (e2_shift),
    .limited_o    (e2_limited),
    .etop_o       (e2_etop),
    .sign_o       (e2_sign),
    .zero_sign_o  (e2_zero_sign)
  );

  // ------------------------------------------------------------------------------------------
  // E1 and E2: binary32 to integer conversion
  // ------------------------------------------------------------------------------------------
  logic [31:0] f2i_result;
  logic [4:0]  f2i_flags;

  od_fpu_f2i u_f2i (
    .clk_i   (clk_i),
    .en_i    (e1_fire && is_f2i),
    .op_i    (op_i),
    .rm_i    (rm),
    .a_i     (a_i),
    .result_o(f2i_result),
    .flags_o (f2i_flags)
  );

  // ------------------------------------------------------------------------------------------
  // E1: result kind and bypass result (no rounding in W)
  // ------------------------------------------------------------------------------------------
  logic        e1_round;
  logic [31:0] e1_bypass_result;
  logic [4:0]  e1_bypass_flags;

  always_comb begin
    e1_round = 1'b0;
    e1_bypass_result = misc_result;
    e1_bypass_flags = {misc_nv, 4'b0000};
    if (is_fma) begin
      e1_round = !fma_spec_valid;
      e1_bypass_result = fma_spec_result;
      e1_bypass_flags = fma_spec_flags;
    end else if (is_divsqrt) begin
      e1_round = !ds_spec_valid;
      e1_bypass_result = ds_spec_result;
      e1_bypass_flags = ds_spec_flags;
    end else if (is_i2f) begin
      e1_round = 1'b1;
    end
  end

  // E1 -> E2 registers (datapath: enable, no reset).
  logic        e2_round_q;
  logic        e2_f2i_q;
  logic        e2_int_q;
  logic [31:0] e2_bypass_result_q;
  logic [4:0]  e2_bypass_flags_q;

  always_ff @(posedge clk_i) begin
    if (e1_fire) begin
      e2_round_q <= e1_round;
      e2_f2i_q <= is_f2i;
      e2_int_q <= is_int;
      e2_rm_q <= rm;
      e2_bypass_result_q <= e1_bypass_result;
      e2_bypass_flags_q <= e1_bypass_flags;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2 -> W registers (datapath: enable, no reset)
  // ------------------------------------------------------------------------------------------
  logic               w_round_q;
  logic               w_int_q;
  od_fpu_rm_e         w_rm_q;
  logic [31:0]        w_bypass_result_q;
  logic [4:0]         w_bypass_flags_q;
  logic [SUM_W-1:0]   w_sum_q;
  logic [SHIFT_W-1:0] w_shift_q;
  logic               w_limited_q;
  logic [ETOP_W-1:0]  w_etop_q;
  logic               w_sign_q;
  logic               w_zero_sign_q;

  always_ff @(posedge clk_i) begin
    if (e2_fire) begin
      w_round_q <= e2_round_q;
      w_int_q <= e2_int_q;
      w_rm_q <= e2_rm_q;
      w_bypass_result_q <= e2_f2i_q ? f2i_result : e2_bypass_result_q;
      w_bypass_flags_q <= e2_f2i_q ? f2i_flags : e2_bypass_flags_q;
      w_sum_q <= e2_sum;
      w_shift_q <= e2_shift;
      w_limited_q <= e2_limited;
      w_etop_q <= e2_etop;
      w_sign_q <= e2_sign;
      w_zero_sign_q <= e2_zero_sign;
    end
  end

  // ------------------------------------------------------------------------------------------
  // W: normalization, rounding and result
  // ------------------------------------------------------------------------------------------
  logic [23:0]       w_mant;
  logic              w_rnd;
  logic              w_grd;
  logic              w_stk;
  logic [ETOP_W-1:0] w_exp;
  logic              w_sign;

  od_fpu_norm u_norm (
    .sum_i      (w_sum_q),
    .shift_i    (w_shift_q),
    .limited_i  (w_limited_q),
    .etop_i     (w_etop_q),
    .sign_i     (w_sign_q),
    .zero_sign_i(w_zero_sign_q),
    .mant_o     (w_mant),
    .rnd_o      (w_rnd),
    .grd_o      (w_grd),
    .stk_o      (w_stk),
    .exp_o      (w_exp),
    .sign_o     (w_sign)
  );

  logic [31:0] round_result;
  logic [4:0]  round_flags;

  od_fpu_round u_round (
    .mant_i  (w_mant),
    .rnd_i   (w_rnd),
    .grd_i   (w_grd),
    .stk_i   (w_stk),
    .exp_i   (w_exp),
    .sign_i  (w_sign),
    .rm_i    (w_rm_q),
    .result_o(round_result),
    .flags_o (round_flags)
  );

  // The divider's busy status is read by the assertions only.
  logic unused_ds_busy;
  assign unused_ds_busy = ds_busy;

  assign out_valid_o = w_valid_q;
  assign out_result_o = w_round_q ? round_result : w_bypass_result_q;
  assign out_fflags_o = w_round_q ? round_flags : w_bypass_flags_q;
  assign out_int_o = w_int_q;

`ifdef OD_ASSERT_ON
  // Operations accepted from E1 and not yet delivered from W (0..2); cleared by kill_i.
  logic [1:0]  ref_count_q;
  logic        delivered;
  logic        killed_q;  // a kill and no acceptance since
  // Copies of the previous cycles for the latency and stability checks.
  logic [1:0]  past_valid_q;
  logic [1:0]  fire_q;
  logic        stall_q;
  logic        kill_q;
  logic        held_q;
  logic [4:0]  op_q;
  logic [63:0] operands_q;
  logic        held_changed;

  assign delivered = out_valid_o && !stall_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      killed_q <= 1'b0;
      past_valid_q <= '0;
      fire_q <= '0;
      stall_q <= 1'b0;
      kill_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      past_valid_q <= {past_valid_q[0], 1'b1};
      fire_q <= {fire_q[0], e1_fire};
      stall_q <= stall_i;
      kill_q <= kill_i;
      held_q <= ds_busy && !kill_i && !kill_e1_i;
      if (kill_i) begin
        ref_count_q <= '0;
      end else begin
        ref_count_q <= ref_count_q + 2'(e1_fire) - 2'(delivered);
      end
      if (kill_i) begin
        killed_q <= 1'b1;
      end else if (e1_fire) begin
        killed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= op_i;
    operands_q <= {a_i, b_i};
  end

  assign held_changed = (op_q != op_i) || (operands_q != {a_i, b_i});

  // No new operation while FDIV.S/FSQRT.S is in progress: the held operation stays presented
  // with the same operands.
  a_no_issue_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!ds_busy || kill_i || kill_e1_i || (in_valid_i && is_divsqrt)));
  a_stable_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(held_q && ds_busy && !kill_i && !kill_e1_i) || !held_changed));
  a_ready_pipelined :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!in_valid_i || is_divsqrt || in_ready_o));
  // Exactly one result per accepted, not killed operation.
  a_result_has_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_valid_o || (ref_count_q != '0)));
  a_op_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ref_count_q == (2'(e2_valid_q) + 2'(w_valid_q))));
  // Fixed latency: accepted in t, no stall and no kill in t+1: the result is shown in t+2.
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(past_valid_q[1] && fire_q[1] && !stall_q && !kill_q) || out_valid_o));
  // No result after a kill until a new operation has been accepted.
  a_no_result_after_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(killed_q && out_valid_o)));
  // The anticipated normalization shift is exact or one position off: after the one-bit
  // correction a nonzero sum has its leading one in the significand's top bit, unless the
  // shift stopped at the subnormal limit.
  a_norm_leading_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_valid_q && w_round_q && (w_sum_q != '0) && !w_limited_q) || w_mant[23]));
  // The predicted shift never moves a one out of the window with its spare top bit.
  logic [SUM_W:0] norm_win;
  assign norm_win = {1'b0, w_sum_q} << w_shift_q;
  a_norm_no_loss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(w_valid_q && w_round_q) || ((norm_win >> w_shift_q) == {1'b0, w_sum_q})));
  a_rm_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_valid_i || (rm_i <= 3'd4)));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {in_valid_i, kill_i, kill_e1_i, stall_i}
  )));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_valid_o || !$isunknown(
      {out_result_o, out_fflags_o, out_int_o}
  )));
`endif

endmodule
