// od_fpu_fma: fused multiply-add datapath, E1 and E2 (rounding follows in W, od_fpu_round).
//
// Computes (+/-)(a * b) (+/-) c with one rounding; FADD/FSUB use b = 1.0 and c = rs2, FMUL
// uses c = zero with the product's sign. The rounding window (SUM_W = 78 bits) places the
// 48-bit product at bits [50:3] (its unit bit at 49) and the addend's significand above it at
// [77:54] before alignment: the addend is shifted right by d = ep + 28 - ec (clamped to 0 when
// the addend is at least 2^28 times larger, or the product is zero, and to 77 when it is far
// smaller), the bits that leave the window collapse into bit 0 (sticky). The gaps keep the
// rounding exact: a clamped addend is at least three bits above the product, and the product
// of one subnormal and one normal operand still has its round and guard bits in the window.
// Special operands (NaN, infinity, invalid products) bypass the datapath with their result.
//
// E1: unpack, three 24x8 partial products (the 24x24 multiply split in thirds), exponent
// difference and addend alignment; registered when en_i. E2: partial-product sum, addition or
// both subtractions in parallel (magnitude selected by the borrow), leading-zero count and the
// normalization shift, limited so that the exponent stays at or above 1 (subnormal results:
// exponent field 0), giving significand, round, guard and sticky bits. The conversion and
// divide/square-root paths inject a ready window (inject_i) into the E2 registers with a zero
// product. E2 outputs are combinational from the registers loaded at the end of E1.
module od_fpu_fma
  import od_pkg::*;
  import od_fpu_pkg::*;
(
  input  logic               clk_i,
  // E1: operation and operands
  input  logic               en_i,        // load the E2 registers (the operation leaves E1)
  input  od_fpu_op_e         op_i,
  input  logic [31:0]        a_i,
  input  logic [31:0]        b_i,
  input  logic [31:0]        c_i,
  input  logic               inject_i,    // take the window below instead of a * b + c
  input  logic [SUM_W-1:0]   inj_sum_i,
  input  logic [ETOP_W-1:0]  inj_etop_i,
  input  logic               inj_sign_i,
  // E1: special-operand result (valid for the multiply-add operations only)
  output logic               spec_valid_o,
  output logic [31:0]        spec_result_o,
  output logic [4:0]         spec_flags_o,
  // E2: normalized result for the rounding stage
  input  logic               e2_rdn_i,    // E2 operation rounds down: sign of an exact zero
  output logic [23:0]        mant_o,      // significand (bit 23 clear: subnormal or zero)
  output logic               rnd_o,       // round bit
  output logic               grd_o,       // bit below the round bit
  output logic               stk_o,       // OR of all lower bits
  output logic [ETOP_W-1:0]  exp_o,       // biased exponent (0: subnormal, >= 255: overflow)
  output logic               sign_o
);

  localparam int unsigned ProdW = 48;
  localparam int unsigned PartBits = 8;  // multiplier bits per partial product
  localparam int unsigned PartW = 24 + PartBits;
  localparam int unsigned ExpW = 11;  // signed exponent arithmetic
  localparam int unsigned AddendOfs = 28;  // addend unit bit 77 vs product unit bit 49
  localparam int unsigned MaxAlign = SUM_W - 1;
  localparam int unsigned StickyAlign = SUM_W - 24;  // shift that moves addend bit 0 to bit 0

  // ------------------------------------------------------------------------------------------
  // E1: operand unpacking. The operation selects the operands late, after the unpacking and
  // the arithmetic where possible, so that its decoding is off the operand paths: FADD/FSUB
  // take b = 1.0 (the product is a << 23 and the exponent a's) and c = rs2, FMUL a zero
  // addend (no window bits, exponent 1, the product's sign).
  // ------------------------------------------------------------------------------------------
  logic is_addsub;
  logic is_mul;
  logic neg_prod;
  logic neg_c;

  assign is_addsub = (op_i == FPU_ADD) || (op_i == FPU_SUB);
  assign is_mul = (op_i == FPU_MUL);
  assign neg_prod = (op_i == FPU_NMSUB) || (op_i == FPU_NMADD);
  assign neg_c = (op_i == FPU_SUB) || (op_i == FPU_MSUB) || (op_i == FPU_NMADD);

  od_f32_t a;
  od_f32_t b;
  od_f32_t rs3;
  od_f32_t c;

  assign a = od_f32_unpack(a_i);
  assign b = od_f32_unpack(b_i);
  assign rs3 = od_f32_unpack(c_i);
  assign c = is_addsub ? b : rs3;

  // Classes of the effective multiplier operand (1.0 for FADD/FSUB) and addend (FMUL: zero).
  logic b_zero;
  logic b_inf;
  logic b_nan;
  logic b_snan;
  logic c_inf;
  logic c_nan;
  logic c_snan;

  assign b_zero = !is_addsub && b.zero;
  assign b_inf = !is_addsub && b.inf;
  assign b_nan = !is_addsub && b.nan;
  assign b_snan = !is_addsub && b.snan;
  assign c_inf = !is_mul && c.inf;
  assign c_nan = !is_mul && c.nan;
  assign c_snan = !is_mul && c.snan;

  logic sign_p;
  logic sign_c;
  logic eff_sub;

  assign sign_p = a.sign ^ (!is_addsub && b.sign) ^ neg_prod;
  assign sign_c = is_mul ? sign_p : (c.sign ^ neg_c);
  assign eff_sub = sign_p ^ sign_c;

  // ------------------------------------------------------------------------------------------
  // E1: special operands
  // ------------------------------------------------------------------------------------------
  logic prod_nan;
  logic prod_invalid;
  logic prod_inf;
  logic any_snan;

  assign prod_nan = a.nan || b_nan;
  assign prod_invalid = (a.inf && b_zero) || (a.zero && b_inf);
  assign prod_inf = (a.inf || b_inf) && !prod_nan;
  assign any_snan = a.snan || b_snan || c_snan;

  always_comb begin
    spec_valid_o = 1'b1;
    spec_result_o = F32_CANON_NAN;
    spec_flags_o = '0;
    if (prod_nan) begin
      spec_flags_o[FLAG_NV] = any_snan;
    end else if (prod_invalid) begin
      spec_flags_o[FLAG_NV] = 1'b1;
    end else if (c_nan) begin
      spec_flags_o[FLAG_NV] = c_snan;
    end else if (prod_inf && c_inf && eff_sub) begin
      spec_flags_o[FLAG_NV] = 1'b1;
    end else if (prod_inf) begin
      spec_result_o = {sign_p, F32_EXP_MAX, 23'd0};
    end else if (c_inf) begin
      spec_result_o = {sign_c, F32_EXP_MAX, 23'd0};
    end else begin
      spec_valid_o = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1: partial products (24x8 each; summed in E2). FADD/FSUB: a * 1.0 = a << 23.
  // ------------------------------------------------------------------------------------------
  logic [PartW-1:0] mul_lo;
  logic [PartW-1:0] mul_mid;
  logic [PartW-1:0] mul_hi;
  logic [PartW-1:0] part_lo;
  logic [PartW-1:0] part_mid;
  logic [PartW-1:0] part_hi;

  assign mul_lo = a.mant * b.mant[PartBits-1:0];
  assign mul_mid = a.mant * b.mant[2*PartBits-1:PartBits];
  assign mul_hi = a.mant * b.mant[23:2*PartBits];
  assign part_lo = is_addsub ? '0 : mul_lo;
  assign part_mid = is_addsub ? '0 : mul_mid;
  assign part_hi = is_addsub ? {1'b0, a.mant, {(PartBits - 1) {1'b0}}} : mul_hi;

  // ------------------------------------------------------------------------------------------
  // E1: exponents and addend alignment
  // ------------------------------------------------------------------------------------------
  logic signed [ExpW-1:0] exp_top_ab;    // a * b: product unit exponent + 28
  logic signed [ExpW-1:0] exp_top_a;     // a * 1.0
  logic signed [ExpW-1:0] exp_top_prod;
  logic signed [ExpW-1:0] exp_c;
  logic                   clamp;
  logic [ETOP_W-1:0]      etop;
  logic signed [ExpW-1:0] align_diff;
  logic [SHIFT_W-1:0]     align;
  logic [SUM_W-2:0]       c_shifted;
  logic [4:0]             c_tz;
  logic                   c_tz_zero;
  logic                   c_sticky;
  logic [SUM_W-1:0]       c_win;

  assign exp_top_ab = $signed({3'b000, a.exp}) + $signed({3'b000, b.exp})
                    - $signed(ExpW'(F32_BIAS)) + $signed(ExpW'(AddendOfs));
  assign exp_top_a = $signed({3'b000, a.exp}) + $signed(ExpW'(AddendOfs));
  assign exp_top_prod = is_addsub ? exp_top_a : exp_top_ab;
  assign exp_c = is_mul ? $signed(ExpW'(1)) : $signed({3'b000, c.exp});
  assign clamp = a.zero || b_zero || (exp_top_prod <= exp_c);
  assign etop = clamp ? ETOP_W'(exp_c) : ETOP_W'(exp_top_prod);
  assign align_diff = exp_top_prod - exp_c;

  always_comb begin
    if (clamp) begin
      align = '0;
    end else if (align_diff > $signed(ExpW'(MaxAlign))) begin
      align = SHIFT_W'(MaxAlign);
    end else begin
      align = SHIFT_W'(align_diff);
    end
  end

  // Window bits 77..1 of the aligned addend. Its bit i falls below bit 1 (into the sticky bit)
  // when align >= i + 54: the sticky bit compares the shift with the addend's trailing-zero
  // count, in parallel with the shifter (a zero addend has 24 trailing zeros: never sticky).
  assign c_shifted = {c.mant, {(SUM_W - 25) {1'b0}}} >> align;

  od_fpu_lzc #(
    .Width(24)
  ) u_tzc (
    .data_i ({<<{c.mant}}),
    .count_o(c_tz),
    .zero_o (c_tz_zero)
  );

  assign c_sticky = (align >= (SHIFT_W'(c_tz) + SHIFT_W'(StickyAlign)));
  assign c_win = is_mul ? '0 : {c_shifted, c_sticky};

  // ------------------------------------------------------------------------------------------
  // E1 -> E2 registers (datapath: enable, no reset)
  // ------------------------------------------------------------------------------------------
  logic [PartW-1:0]  part_lo_q;
  logic [PartW-1:0]  part_mid_q;
  logic [PartW-1:0]  part_hi_q;
  logic [SUM_W-1:0]  c_win_q;
  logic [ETOP_W-1:0] etop_q;
  logic              eff_sub_q;
  logic              sign_p_q;
  logic              sign_c_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (inject_i) begin
        part_lo_q <= '0;
        part_mid_q <= '0;
        part_hi_q <= '0;
        c_win_q <= inj_sum_i;
        etop_q <= inj_etop_i;
        eff_sub_q <= 1'b0;
        sign_p_q <= inj_sign_i;
        sign_c_q <= inj_sign_i;
      end else begin
        part_lo_q <= part_lo;
        part_mid_q <= part_mid;
        part_hi_q <= part_hi;
        c_win_q <= c_win;
        etop_q <= etop;
        eff_sub_q <= eff_sub;
        sign_p_q <= sign_p;
        sign_c_q <= sign_c;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: product, sum and normalization shift
  // ------------------------------------------------------------------------------------------
  logic [ProdW-1:0] prod;
  logic [SUM_W-1:0] p_win;
  logic [SUM_W-1:0] sum_add;
  logic [SUM_W:0]   diff_pc;  // product - addend, with the borrow in the top bit
  logic [SUM_W-1:0] diff_cp;  // addend - product
  logic             c_larger;
  logic [SUM_W-1:0] sum;
  logic             sign_nz;

  assign prod = {part_hi_q, {(2 * PartBits) {1'b0}}}
              + {{PartBits{1'b0}}, part_mid_q, {PartBits{1'b0}}}
              + {{(2 * PartBits) {1'b0}}, part_lo_q};
  assign p_win = {{(SUM_W - ProdW - 3) {1'b0}}, prod, 3'b000};
  assign sum_add = p_win + c_win_q;
  assign diff_pc = {1'b0, p_win} - {1'b0, c_win_q};
  assign diff_cp = c_win_q - p_win;
  assign c_larger = diff_pc[SUM_W];

  always_comb begin
    if (!eff_sub_q) begin
      sum = sum_add;
      sign_nz = sign_p_q;
    end else if (c_larger) begin
      sum = diff_cp;
      sign_nz = sign_c_q;
    end else begin
      sum = diff_pc[SUM_W-1:0];
      sign_nz = sign_p_q;
    end
  end

  logic [SHIFT_W-1:0] lead_zeros;
  logic               sum_zero;
  logic [ETOP_W-1:0]  shift_limit;
  logic [SHIFT_W-1:0] shift;
  logic [SUM_W-1:0]   norm;

  od_fpu_lzc #(
    .Width(SUM_W)
  ) u_lzc (
    .data_i (sum),
    .count_o(lead_zeros),
    .zero_o (sum_zero)
  );

  // The shift stops where the exponent of the top bit would fall below 1 (subnormal result).
  assign shift_limit = etop_q - ETOP_W'(1);
  assign shift = (ETOP_W'(lead_zeros) <= shift_limit) ? lead_zeros : shift_limit[SHIFT_W-1:0];
  assign norm = sum << shift;
  assign mant_o = norm[SUM_W-1-:24];
  assign rnd_o = norm[SUM_W-25];
  assign grd_o = norm[SUM_W-26];
  assign stk_o = |norm[SUM_W-27:0];
  assign exp_o = norm[SUM_W-1] ? (etop_q - ETOP_W'(shift)) : '0;
  // An exact zero is +0 except in round-down mode, unless both terms are zeros of one sign.
  assign sign_o = sum_zero ? (eff_sub_q ? e2_rdn_i : sign_p_q) : sign_nz;

  // Only the sign and the unpacked significands and exponents feed the datapath.
  logic unused_fields;
  assign unused_fields = ^{c.zero, c_tz_zero, align_diff[ExpW-1], shift_limit[ETOP_W-1:SHIFT_W]};

endmodule
