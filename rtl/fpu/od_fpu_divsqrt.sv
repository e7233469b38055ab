// od_fpu_divsqrt: iterative FDIV.S and FSQRT.S, radix 2, fixed latency, cancellable.
//
// The operation is held in E1 by the core (valid_i stays high with the same operands) for
// 28 cycles: set-up in the first cycle t (subnormal operands normalized by a leading-zero
// count and shift; divide: the dividend doubled when its significand is below the divisor's,
// so the quotient lies in [1, 2); square root: the significand doubled for an odd exponent),
// 26 iterations in t+1..t+26 (one quotient or root bit each: a 26-bit or 30-bit trial
// subtraction), and the hand-over cycle t+27 in which done_o is set and the result window is
// valid: the 26-bit quotient or root (24 significand bits, round and guard) and the sticky bit
// (remainder not zero), placed in the rounding window for the shared adder in E2 and the
// normalization and rounding in W (which also denormalize subnormal quotients). kill_i
// detaches the operation from E1; it iterates on to the hand-over state, whose registers hold
// the window with the operation's tag (FSQRT.S, a_i, b_i) until the next set-up or retire_i.
// A new operation that finds a squashed one (iterating, or handed over and not in E2 or W:
// two cycles after leave_i) compares the tag in its first cycle: in t+1 a match takes it, a
// miss sets up from the held operands (29 cycles). No early out: special operands take the
// same 28 cycles and bypass the window.
module od_fpu_divsqrt
  import od_pkg::*;
  import od_fpu_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,
  // E1: the held operation
  input  logic               valid_i,     // FDIV.S or FSQRT.S in E1
  input  logic               sqrt_i,      // FSQRT.S (else FDIV.S)
  input  logic [31:0]        a_i,
  input  logic [31:0]        b_i,
  input  logic               kill_i,      // the operation in E1 is squashed (detached)
  input  logic               leave_i,     // the operation leaves E1 at the end of this cycle
  input  logic               retire_i,    // an FDIV.S or FSQRT.S retires at W
  // status
  output logic               busy_o,      // the operation in E1 owns the unit
  output logic               done_o,      // hand-over cycle: the outputs below are valid
  // result window and special result
  output logic [SUM_W-1:0]   sum_o,
  output logic [ETOP_W-1:0]  etop_o,
  output logic               sign_o,
  output logic               spec_valid_o,
  output logic [31:0]        spec_result_o,
  output logic [4:0]         spec_flags_o
);

  localparam int unsigned NumIter = 26;
  localparam int unsigned CountW = $clog2(NumIter);
  localparam logic [CountW-1:0] LastIter = CountW'(NumIter - 1);
  localparam int unsigned ExpW = 11;
  localparam int unsigned QuotW = 26;
  localparam int unsigned RemW = 28;
  localparam int unsigned RadW = 52;
  localparam int unsigned SigPos = 3;  // window bit of the quotient's least significant bit
  localparam int unsigned SigLz = SUM_W - SigPos - QuotW;  // leading zeros of the placed quotient

  typedef enum logic [1:0] {
    DsIdle,
    DsIter,
    DsDone
  } ds_state_e;

  // ------------------------------------------------------------------------------------------
  // Control: iteration state, the attached operation, the pending tag compare
  // ------------------------------------------------------------------------------------------
  ds_state_e         state_q;
  ds_state_e         state_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              attached_q;  // the operation in E1 owns the unit
  logic              cmp_q;       // its first cycle registered a tag compare (resolved now)
  logic              match_q;     // ... and the tag matched
  logic [1:0]        fly_q;       // the handed-over operation is in E2 ([0]) or W ([1])
  logic              accept;
  logic              squashed;    // the unit holds a squashed operation
  logic              start;       // set-up in this cycle
  logic              miss;        // t+1 after a compare that did not match: set-up now

  assign accept = valid_i && !attached_q && !kill_i;
  assign squashed = (state_q == DsIter) || ((state_q == DsDone) && (fly_q == '0));
  assign miss = cmp_q && !match_q;
  assign start = (accept && !squashed) || miss;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DsIdle: state_d = DsIdle;
      DsIter: begin
        if (count_q == LastIter) begin
          state_d = DsDone;
        end
      end
      default: begin  // DsDone
        if (retire_i) begin
          state_d = DsIdle;
        end
      end
    endcase
    // A miss sets up from the operands E1 holds; squashed in that cycle, they are not the
    // tag's, and the unit is left idle.
    if ((accept && !squashed) || (miss && !kill_i)) begin
      state_d = DsIter;
    end else if (miss) begin
      state_d = DsIdle;
    end
  end

  always_comb begin
    count_d = count_q;
    if (start) begin
      count_d = '0;
    end else if (state_q == DsIter) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DsIdle;
      count_q <= '0;
      attached_q <= 1'b0;
      cmp_q <= 1'b0;
      fly_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      cmp_q <= accept && squashed;
      fly_q <= {fly_q[0], leave_i};
      if (accept) begin
        attached_q <= 1'b1;
      end else if (leave_i || kill_i) begin
        attached_q <= 1'b0;
      end
    end
  end

  // Tag of the unit's operation, rewritten at every accepted operation.
  logic        tag_sqrt_q;
  logic [31:0] tag_a_q;
  logic [31:0] tag_b_q;
  logic        tag_equal;

  assign tag_equal = (sqrt_i == tag_sqrt_q) && (a_i == tag_a_q) && (b_i == tag_b_q);

  always_ff @(posedge clk_i) begin
    if (accept) begin
      tag_sqrt_q <= sqrt_i;
      tag_a_q <= a_i;
      tag_b_q <= b_i;
      match_q <= tag_equal;
    end
  end

  assign busy_o = attached_q;
  assign done_o = attached_q && !miss && (state_q == DsDone);

  // ------------------------------------------------------------------------------------------
  // Set-up: unpack and normalize the operands
  // ------------------------------------------------------------------------------------------
  od_f32_t a;
  od_f32_t b;

  assign a = od_f32_unpack(a_i);
  assign b = od_f32_unpack(b_i);

  logic [4:0]  a_lz;
  logic [4:0]  b_lz;
  logic        a_lz_zero;
  logic        b_lz_zero;
  logic [23:0] a_norm;
  logic [23:0] b_norm;

  od_fpu_lzc #(
    .Width(24)
  ) u_lzc_a (
    .data_i (a.mant),
    .count_o(a_lz),
    .zero_o (a_lz_zero)
  );

  od_fpu_lzc #(
    .Width(24)
  ) u_lzc_b (
    .data_i (b.mant),
    .count_o(b_lz),
    .zero_o (b_lz_zero)
  );

  assign a_norm = a.mant << a_lz;
  assign b_norm = b.mant << b_lz;

  // Unbiased exponents of the normalized significands.
  logic signed [ExpW-1:0] a_exp;
  logic signed [ExpW-1:0] b_exp;

  assign a_exp = $signed({3'b000, a.exp}) - $signed({6'd0, a_lz}) - $signed(ExpW'(F32_BIAS));
  assign b_exp = $signed({3'b000, b.exp}) - $signed({6'd0, b_lz}) - $signed(ExpW'(F32_BIAS));

  // Divide: the dividend is doubled when smaller than the divisor (quotient in [1, 2)).
  logic                   div_small;
  logic signed [ExpW-1:0] div_exp;

  // The exponent correction for div_small is applied at the hand-over (off the set-up path).
  assign div_small = (a_norm < b_norm);
  assign div_exp = a_exp - b_exp;

  // Square root: radicand in [1, 4) with an even exponent.
  logic                   sqrt_odd;
  logic signed [ExpW-1:0] sqrt_exp;
  logic [RadW-1:0]        radicand;

  assign sqrt_odd = a_exp[0];
  assign sqrt_exp = a_exp >>> 1;
  assign radicand = sqrt_odd ? {a_norm, 28'd0} : {1'b0, a_norm, 27'd0};

  // Special operands.
  logic        spec_valid;
  logic [31:0] spec_result;
  logic [4:0]  spec_flags;
  logic        quot_sign;

  assign quot_sign = a.sign ^ b.sign;

  always_comb begin
    spec_valid = 1'b1;
    spec_result = F32_CANON_NAN;
    spec_flags = '0;
    if (sqrt_i) begin
      if (a.nan) begin
        spec_flags[FLAG_NV] = a.snan;
      end else if (a.zero) begin
        spec_result = a_i;
      end else if (a.sign) begin
        spec_flags[FLAG_NV] = 1'b1;
      end else if (a.inf) begin
        spec_result = a_i;
      end else begin
        spec_valid = 1'b0;
      end
    end else begin
      if (a.nan || b.nan) begin
        spec_flags[FLAG_NV] = a.snan || b.snan;
      end else if ((a.inf && b.inf) || (a.zero && b.zero)) begin
        spec_flags[FLAG_NV] = 1'b1;
      end else if (a.inf) begin
        spec_result = {quot_sign, F32_EXP_MAX, 23'd0};
      end else if (b.zero) begin
        spec_result = {quot_sign, F32_EXP_MAX, 23'd0};
        spec_flags[FLAG_DZ] = 1'b1;
      end else if (a.zero || b.inf) begin
        spec_result = {quot_sign, 31'd0};
      end else begin
        spec_valid = 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Iteration registers (datapath: enable, no reset). rem_q holds the partial remainder,
  // quot_q the quotient or root bits found so far, rad_q the radicand bits not yet used
  // (square root) or the divisor in its low bits (divide).
  // ------------------------------------------------------------------------------------------
  logic [RemW-1:0]        rem_q;
  logic [QuotW-1:0]       quot_q;
  logic [RadW-1:0]        rad_q;
  logic                   sqrt_q;
  logic signed [ExpW-1:0] exp_q;
  logic                   small_q;
  logic                   sign_q;
  logic                   spec_valid_q;
  logic [31:0]            spec_result_q;
  logic [4:0]             spec_flags_q;

  // Divide step: compare the remainder with the divisor, subtract when it fits, shift.
  logic [23:0]     divisor;
  logic [RemW:0]   div_trial;
  logic            div_fits;
  logic [RemW-1:0] div_rem_next;

  assign divisor = rad_q[23:0];
  assign div_trial = {1'b0, rem_q} - {5'd0, divisor};
  assign div_fits = !div_trial[RemW];
  assign div_rem_next = div_fits ? {div_trial[RemW-2:0], 1'b0} : {rem_q[RemW-2:0], 1'b0};

  // Square-root step: bring down two radicand bits, try to subtract 4 * root + 1.
  logic [RemW+1:0] sqrt_shifted;
  logic [RemW+2:0] sqrt_trial;
  logic            sqrt_fits;
  logic [RemW-1:0] sqrt_rem_next;

  assign sqrt_shifted = {rem_q, rad_q[RadW-1-:2]};
  assign sqrt_trial = {1'b0, sqrt_shifted} - {3'd0, quot_q, 2'b01};
  assign sqrt_fits = !sqrt_trial[RemW+2];
  assign sqrt_rem_next = sqrt_fits ? sqrt_trial[RemW-1:0] : sqrt_shifted[RemW-1:0];

  always_ff @(posedge clk_i) begin
    if (start) begin
      rem_q <= sqrt_i ? '0 : (div_small ? {3'd0, a_norm, 1'b0} : {4'd0, a_norm});
      quot_q <= '0;
      rad_q <= sqrt_i ? radicand : {28'd0, b_norm};
      sqrt_q <= sqrt_i;
      exp_q <= sqrt_i ? sqrt_exp : div_exp;
      small_q <= !sqrt_i && div_small;
      sign_q <= sqrt_i ? 1'b0 : quot_sign;
      spec_valid_q <= spec_valid;
      spec_result_q <= spec_result;
      spec_flags_q <= spec_flags;
    end else if (state_q == DsIter) begin
      if (sqrt_q) begin
        rem_q <= sqrt_rem_next;
        quot_q <= {quot_q[QuotW-2:0], sqrt_fits};
        rad_q <= {rad_q[RadW-3:0], 2'b00};
      end else begin
        rem_q <= div_rem_next;
        quot_q <= {quot_q[QuotW-2:0], div_fits};
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Hand-over: place the quotient in the rounding window. Its top bit is at SUM_W-1-SigLz with
  // the biased exponent exp_q - small_q + 127, so the window's top bit has
  // etop = exp_q - small_q + 127 + SigLz.
  // Below etop = 1 every bit is far under half the smallest subnormal: only the sticky bit is
  // kept (the quotient is never zero).
  // ------------------------------------------------------------------------------------------
  logic signed [ExpW-1:0] etop_full;
  logic                   rem_nonzero;

  assign etop_full = exp_q - $signed(ExpW'(small_q)) + $signed(ExpW'(F32_BIAS + SigLz));
  assign rem_nonzero = (rem_q != '0);

  always_comb begin
    if (etop_full < $signed(ExpW'(1))) begin
      sum_o = {{(SUM_W - 1) {1'b0}}, 1'b1};
      etop_o = ETOP_W'(1);
    end else begin
      sum_o = {{SigLz{1'b0}}, quot_q, {(SigPos - 1) {1'b0}}, rem_nonzero};
      etop_o = ETOP_W'(etop_full);
    end
  end

  assign sign_o = sign_q;
  assign spec_valid_o = spec_valid_q;
  assign spec_result_o = spec_result_q;
  assign spec_flags_o = spec_flags_q;

  logic unused_fields;
  assign unused_fields = ^{a_lz_zero, b_lz_zero, b.exp[0], div_trial[RemW-1], rad_q[RadW-1:24],
                           etop_full[ExpW-1]};

`ifdef OD_ASSERT_ON
  // Reference count of the cycles since a set-up (0: not iterating).
  localparam int unsigned DoneCycle = NumIter + 1;
  logic [4:0] ref_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_cycle_q <= '0;
    end else if ((accept && !squashed) || (miss && !kill_i)) begin
      ref_cycle_q <= 5'd1;
    end else if (miss || (32'(ref_cycle_q) == DoneCycle)) begin
      ref_cycle_q <= '0;
    end else if (ref_cycle_q != '0) begin
      ref_cycle_q <= ref_cycle_q + 5'd1;
    end
  end

  // The hand-over state is reached exactly 27 cycles after the set-up.
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((ref_cycle_q == '0) || ((state_q == DsDone) == (32'(ref_cycle_q) == DoneCycle))));
  a_iter_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == DsIter) == ((ref_cycle_q != '0) && (32'(ref_cycle_q) < DoneCycle))));
  // The operation is held in E1 while attached: valid_i stays high until kill or leave.
  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!busy_o || valid_i || kill_i));
  a_leave_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!leave_i || done_o));
  // E1 holds its operands: a miss sets up on the values the compare saw.
  a_miss_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!miss || kill_i || ((sqrt_i == tag_sqrt_q) && (a_i == tag_a_q) && (b_i == tag_b_q))));
  // The quotient and root of non-special operands have their top bit set at the hand-over.
  a_quot_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!done_o || spec_valid_q || quot_q[QuotW-1]));
`endif

endmodule
