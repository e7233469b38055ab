// od_fpu_misc: the FPU operations that need no rounding, computed in E1.
//
// Sign injection (FSGNJ, FSGNJN, FSGNJX: bit operations, no NaN canonicalization), FMIN and
// FMAX (IEEE 754-2019 minimumNumber/maximumNumber: a NaN operand yields the other operand,
// two NaNs the canonical NaN, -0 orders below +0), the compares FEQ (quiet: NV only for a
// signalling NaN), FLT and FLE (signalling: NV for any NaN), FCLASS (one-hot class mask) and
// the moves FMV.X.W and FMV.W.X (bit copies). Only NV can be raised here.
// Timing: one 31-bit magnitude compare and the result multiplexer. Combinational.
module od_fpu_misc
  import od_pkg::*;
  import od_fpu_pkg::*;
(
  input  od_fpu_op_e  op_i,
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  output logic [31:0] result_o,
  output logic        nv_o
);

  od_f32_t a;
  od_f32_t b;

  assign a = od_f32_unpack(a_i);
  assign b = od_f32_unpack(b_i);

  // Order of two non-NaN operands: a_lt_b with -0 < +0 (min/max), a_lt_b_num and a_eq_b_num
  // with -0 == +0 (compares).
  logic mag_lt;
  logic mag_eq;
  logic both_zero;
  logic a_lt_b;
  logic a_lt_b_num;
  logic a_eq_b_num;

  assign mag_lt = (a_i[30:0] < b_i[30:0]);
  assign mag_eq = (a_i[30:0] == b_i[30:0]);
  assign both_zero = a.zero && b.zero;

  always_comb begin
    if (a.sign != b.sign) begin
      a_lt_b = a.sign;
    end else if (a.sign) begin
      a_lt_b = !mag_lt && !mag_eq;
    end else begin
      a_lt_b = mag_lt;
    end
  end

  assign a_lt_b_num = a_lt_b && !both_zero;
  assign a_eq_b_num = (a_i == b_i) || both_zero;

  // FCLASS mask, bit i set for class i of the F extension.
  logic [9:0] class_mask;
  logic       a_sub;

  assign a_sub = (a_i[30:23] == 8'h00) && !a.zero;
  assign class_mask = {
    a.nan && !a.snan,                          // 9 quiet NaN
    a.snan,                                    // 8 signalling NaN
    !a.sign && a.inf,                          // 7 +inf
    !a.sign && !a.inf && !a.nan && a.mant[23], // 6 +normal
    !a.sign && a_sub,                          // 5 +subnormal
    !a.sign && a.zero,                         // 4 +0
    a.sign && a.zero,                          // 3 -0
    a.sign && a_sub,                           // 2 -subnormal
    a.sign && !a.inf && !a.nan && a.mant[23],  // 1 -normal
    a.sign && a.inf                            // 0 -inf
  };

  // Minimum and maximum: a NaN operand loses to a number.
  logic [31:0] min_max;
  logic        want_min;

  assign want_min = (op_i == FPU_MIN);

  always_comb begin
    if (a.nan && b.nan) begin
      min_max = F32_CANON_NAN;
    end else if (a.nan) begin
      min_max = b_i;
    end else if (b.nan) begin
      min_max = a_i;
    end else if (want_min) begin
      min_max = a_lt_b ? a_i : b_i;
    end else begin
      min_max = a_lt_b ? b_i : a_i;
    end
  end

  logic any_nan;
  logic any_snan;

  assign any_nan = a.nan || b.nan;
  assign any_snan = a.snan || b.snan;

  always_comb begin
    result_o = a_i;
    nv_o = 1'b0;
    unique case (op_i)
      FPU_SGNJ: result_o = {b_i[31], a_i[30:0]};
      FPU_SGNJN: result_o = {!b_i[31], a_i[30:0]};
      FPU_SGNJX: result_o = {a_i[31] ^ b_i[31], a_i[30:0]};
      FPU_MIN, FPU_MAX: begin
        result_o = min_max;
        nv_o = any_snan;
      end
      FPU_EQ: begin
        result_o = {31'd0, !any_nan && a_eq_b_num};
        nv_o = any_snan;
      end
      FPU_LT: begin
        result_o = {31'd0, !any_nan && a_lt_b_num};
        nv_o = any_nan;
      end
      FPU_LE: begin
        result_o = {31'd0, !any_nan && (a_lt_b_num || a_eq_b_num)};
        nv_o = any_nan;
      end
      FPU_CLASS: result_o = {22'd0, class_mask};
      default: result_o = a_i;  // FPU_MV_X_W, FPU_MV_W_X; other operations do not use it
    endcase
  end

  // The exponent and significand views are not needed for these operations.
  logic unused_fields;
  assign unused_fields = ^{a.exp, a.mant[22:0], b.exp, b.mant, b.inf};

endmodule
