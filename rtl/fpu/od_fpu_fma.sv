// od_fpu_fma: fused multiply-add datapath, E1 and E2 (normalization and rounding follow in W).
//
// Computes (+/-)(a * b) (+/-) c with one rounding; FADD/FSUB use b = 1.0 and c = rs2, FMUL a
// zero addend. The rounding window (SUM_W = 78 bits) holds the product at [50:3] (unit bit 49)
// and the addend at [77:54] before its right shift by d = ep + 28 - ec (0 when the addend is
// at least 2^28 times larger or the product is zero, at most 77); bits shifted out collapse
// into bit 0 (sticky). Special operands bypass the datapath with their result.
// E1: unpack; the 24x24 multiply as 24 partial products reduced by a tree of 3:2 compressors
// to two 48-bit carry-save vectors (no carry propagation); in parallel the exponent
// difference and the addend alignment; the addend is inverted for an effective subtraction.
// E2: one 3:2 compressor merges the carry-save product and the addend, one 79-bit adder
// gives the sum with carry-in 0 and 1 (the magnitude is the inverted first or the second for
// a subtraction), and a leading-zero anticipator on the adder's inputs predicts the
// normalization shift (exact or one position off either way), limited so that the exponent
// stays at or above 1. No carry chain follows the adder. W (od_fpu_norm): shift, one-bit
// correction, rounding. The conversion and divide/square-root paths inject a window
// (inject_i) with a zero product. Registered when en_i; E2 outputs are combinational.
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
  // E2: unnormalized sum for the normalization in W
  input  logic               e2_rdn_i,    // E2 operation rounds down: sign of an exact zero
  output logic [SUM_W-1:0]   sum_o,       // magnitude of the sum (bit SUM_W-1 at exponent etop)
  output logic [SHIFT_W-1:0] shift_o,     // anticipated left shift, at most etop - 1
  output logic               limited_o,   // shift_o is etop - 1: no further left shift
  output logic [ETOP_W-1:0]  etop_o,      // biased exponent of window bit SUM_W-1
  output logic               sign_o,      // sign of a nonzero sum
  output logic               zero_sign_o  // sign of an exact zero sum
);

  localparam int unsigned ProdW = 48;
  localparam int unsigned TermW = SUM_W + 1;  // two's-complement sum: the window and a sign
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
  // E1: 24x24 multiply in carry-save form. Row j is a AND b[j], weighted 2^j; each level of the
  // tree replaces three rows by their bitwise sum and their carries (one position up), so the
  // 24 rows become two after 7 levels of full adders. Every row is non-negative and the rows
  // always add up to the product (below 2^48), so no carry leaves the 48 bits.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned MulRows = 24;
  localparam int unsigned CsaLevels = 7;

  // Full-adder groups of one level: three rows each.
  function automatic int unsigned csa_groups(input int unsigned rows);
    int unsigned groups;
    int unsigned rest;
    groups = 0;
    rest = rows;
    while (rest >= 3) begin
      groups++;
      rest -= 3;
    end
    return groups;
  endfunction

  // Rows left after a number of reduction levels: 24 16 11 8 6 4 3 2.
  function automatic int unsigned csa_rows(input int unsigned levels);
    int unsigned rows;
    rows = MulRows;
    for (int unsigned l = 0; l < levels; l++) begin
      rows = rows - csa_groups(rows);
    end
    return rows;
  endfunction

  if (csa_rows(CsaLevels) != 2) begin : gen_csa_check
    $fatal(1, "od_fpu_fma: the compressor tree must end in two rows");
  end

  for (genvar l = 0; l <= CsaLevels; l++) begin : gen_csa
    localparam int unsigned Rows = csa_rows(l);
    logic [ProdW-1:0] row[Rows];
    if (l == 0) begin : gen_rows
      for (genvar j = 0; j < MulRows; j++) begin : gen_row
        assign row[j] = ProdW'(a.mant & {24{b.mant[j]}}) << j;
      end
    end else begin : gen_level
      localparam int unsigned InRows = csa_rows(l - 1);
      localparam int unsigned Groups = csa_groups(InRows);
      for (genvar g = 0; g < Groups; g++) begin : gen_fa
        logic [ProdW-1:0] x;
        logic [ProdW-1:0] y;
        logic [ProdW-1:0] z;
        assign x = gen_csa[l-1].row[3*g];
        assign y = gen_csa[l-1].row[3*g+1];
        assign z = gen_csa[l-1].row[3*g+2];
        assign row[2*g] = x ^ y ^ z;
        assign row[2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar r = 3 * Groups; r < InRows; r++) begin : gen_pass
        assign row[2*Groups+r-3*Groups] = gen_csa[l-1].row[r];
      end
    end
  end

  // FADD/FSUB: a * 1.0 = a << 23, one row.
  logic [ProdW-1:0] prod_s;
  logic [ProdW-1:0] prod_c;

  assign prod_s = is_addsub ? {1'b0, a.mant, 23'd0} : gen_csa[CsaLevels].row[0];
  assign prod_c = is_addsub ? '0 : gen_csa[CsaLevels].row[1];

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

  // The adder computes product + addend, or product - addend as product + ~addend + 1: the
  // inverted addend with its sign bit is the third term of E2.
  logic [TermW-1:0] c_term;

  assign c_term = {eff_sub, c_win ^ {SUM_W{eff_sub}}};

  // ------------------------------------------------------------------------------------------
  // E1 -> E2 registers (datapath: enable, no reset)
  // ------------------------------------------------------------------------------------------
  logic [ProdW-1:0]  prod_s_q;
  logic [ProdW-1:0]  prod_c_q;
  logic [TermW-1:0]  c_term_q;
  logic [ETOP_W-1:0] etop_q;
  logic              eff_sub_q;
  logic              sign_p_q;
  logic              sign_c_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (inject_i) begin
        prod_s_q <= '0;
        prod_c_q <= '0;
        c_term_q <= {1'b0, inj_sum_i};
        etop_q <= inj_etop_i;
        eff_sub_q <= 1'b0;
        sign_p_q <= inj_sign_i;
        sign_c_q <= inj_sign_i;
      end else begin
        prod_s_q <= prod_s;
        prod_c_q <= prod_c;
        c_term_q <= c_term;
        etop_q <= etop;
        eff_sub_q <= eff_sub;
        sign_p_q <= sign_p;
        sign_c_q <= sign_c;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: one 3:2 compressor, then one adder with carry-in 0 (sum0) and 1 (sum1) in parallel.
  // Addition: sum0. Subtraction: sum1 is product - addend; when it is negative (sign of sum0,
  // equal except at zero), the magnitude -sum1 is ~sum0, so no second carry chain follows.
  // ------------------------------------------------------------------------------------------
  logic [TermW-1:0] p_s_win;
  logic [TermW-1:0] p_c_win;
  logic [TermW-1:0] add_x;
  logic [TermW-1:0] add_y;
  logic [TermW-1:0] sum0;
  logic [TermW-1:0] sum1;
  logic             negative;

  assign p_s_win = {{(TermW - ProdW - 3) {1'b0}}, prod_s_q, 3'b000};
  assign p_c_win = {{(TermW - ProdW - 3) {1'b0}}, prod_c_q, 3'b000};
  assign add_x = p_s_win ^ p_c_win ^ c_term_q;
  assign add_y = ((p_s_win & p_c_win) | (p_s_win & c_term_q) | (p_c_win & c_term_q)) << 1;
  assign sum0 = add_x + add_y;
  assign sum1 = add_x + add_y + TermW'(1);
  assign negative = sum0[TermW-1];

  always_comb begin
    if (negative) begin
      sum_o = ~sum0[SUM_W-1:0];
    end else if (eff_sub_q) begin
      sum_o = sum1[SUM_W-1:0];
    end else begin
      sum_o = sum0[SUM_W-1:0];
    end
  end

  assign sign_o = negative ? sign_c_q : sign_p_q;
  // An exact zero is +0 except in round-down mode, unless both terms are zeros of one sign.
  assign zero_sign_o = eff_sub_q ? e2_rdn_i : sign_p_q;
  assign etop_o = etop_q;

  // ------------------------------------------------------------------------------------------
  // E2: leading-zero anticipation from the adder's inputs, in parallel with the adder. With
  // t, g, z the bitwise propagate, generate and zero of add_x and add_y, an indicator bit is
  // set where a string of equal digits of the sum ends; the first indicator bit from the top
  // is the position of the magnitude's leading one, or one position off in either direction
  // (below when the carries reach it, above for sum1 = sum0 + 1), which W corrects by one
  // bit. The indicator at the sign position counts as window bit SUM_W-1. A one is forced at
  // the position where the shift reaches etop - 1, so the count is the limited shift.
  // ------------------------------------------------------------------------------------------
  logic [TermW-1:0] lza_t;
  logic [TermW-1:0] lza_g;
  logic [TermW-1:0] lza_z;
  logic [TermW-1:0] lza_t_up;
  logic [TermW-1:0] lza_g_dn;
  logic [TermW-1:0] lza_z_dn;
  logic [TermW-1:0] lza_ind;
  logic [SUM_W-1:0] limit_pos;
  logic [SUM_W-1:0] lead;
  logic [ETOP_W-1:0] limit;
  logic              lead_zero;

  assign lza_t = add_x ^ add_y;
  assign lza_g = add_x & add_y;
  assign lza_z = ~(add_x | add_y);
  assign lza_t_up = {1'b0, lza_t[TermW-1:1]};
  assign lza_g_dn = {lza_g[TermW-2:0], 1'b0};
  assign lza_z_dn = {lza_z[TermW-2:0], 1'b1};

  for (genvar i = 0; i < TermW; i++) begin : gen_lza
    assign lza_ind[i] = lza_t_up[i] ?
        ((lza_g[i] && !lza_z_dn[i]) || (lza_z[i] && !lza_g_dn[i])) :
        ((lza_z[i] && !lza_z_dn[i]) || (lza_g[i] && !lza_g_dn[i]));
  end

  // Window bit i is the top after a shift of SUM_W-1-i: the limit etop - 1 is reached there
  // when etop = SUM_W - i.
  for (genvar i = 0; i < SUM_W; i++) begin : gen_limit
    assign limit_pos[i] = (etop_q == ETOP_W'(SUM_W - i));
  end

  assign lead = lza_ind[SUM_W-1:0] | {lza_ind[SUM_W], {(SUM_W - 1) {1'b0}}} | limit_pos;

  od_fpu_lzc #(
    .Width(SUM_W)
  ) u_lza_count (
    .data_i (lead),
    .count_o(shift_o),
    .zero_o (lead_zero)
  );

  assign limit = etop_q - ETOP_W'(1);
  assign limited_o = (ETOP_W'(shift_o) == limit);

  // Only the sign and the unpacked significands and exponents feed the datapath; the bottom
  // propagate bit has no indicator above it to use it; an all-zero indicator needs no flag.
  logic unused_fields;
  assign unused_fields = ^{c.zero, c_tz_zero, align_diff[ExpW-1], sum1[SUM_W], lza_t[0], lead_zero};

endmodule
