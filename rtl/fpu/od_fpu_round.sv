// od_fpu_round: rounding of the normalized result, in W.
//
// Takes the 24-bit significand, round bit, guard bit and sticky bit and the biased exponent
// formed by the normalization in W, od_fpu_norm (exponent 0, significand bit 23 clear: subnormal).
// Rounding adds the round-up bit to {exponent, fraction} in one 31-bit increment, so a carry
// out of the fraction moves the exponent (including subnormal to normal). An exponent of 255
// or more before or after rounding is an overflow: infinity or the largest finite number by
// rounding mode. Underflow is detected after rounding, as the F extension requires: a
// subnormal result is tiny unless rounding with an unbounded exponent range (one bit further
// down, on the guard bit) reaches 2^-126; UF is tiny and inexact. Timing: the round decision,
// a 31-bit increment and the result multiplexer. Combinational.
module od_fpu_round
  import od_fpu_pkg::*;
(
  input  logic [23:0]       mant_i,
  input  logic              rnd_i,
  input  logic              grd_i,
  input  logic              stk_i,
  input  logic [ETOP_W-1:0] exp_i,
  input  logic              sign_i,
  input  od_fpu_rm_e        rm_i,
  output logic [31:0]       result_o,
  output logic [4:0]        flags_o
);

  logic        up;
  logic        up_unbounded;
  logic        inexact;
  logic [30:0] rounded;
  logic        ovf;
  logic        tiny;
  logic        to_inf;

  assign up = od_fpu_round_up(rm_i, sign_i, mant_i[0], rnd_i, grd_i || stk_i);
  assign up_unbounded = od_fpu_round_up(rm_i, sign_i, rnd_i, grd_i, stk_i);
  assign inexact = rnd_i || grd_i || stk_i;
  assign rounded = {exp_i[7:0], mant_i[22:0]} + 31'(up);
  assign ovf = (exp_i >= ETOP_W'(F32_EXP_MAX)) || (rounded[30:23] == F32_EXP_MAX);
  assign tiny = (exp_i == '0) && !((&mant_i[22:0]) && rnd_i && up_unbounded);
  assign to_inf = (rm_i == RM_RNE) || (rm_i == RM_RMM) || ((rm_i == RM_RDN) && sign_i) ||
                  ((rm_i == RM_RUP) && !sign_i);

  always_comb begin
    flags_o = '0;
    flags_o[FLAG_NX] = inexact || ovf;
    if (ovf) begin
      flags_o[FLAG_OF] = 1'b1;
      result_o = to_inf ? {sign_i, F32_EXP_MAX, 23'd0} : {sign_i, 8'hfe, 23'h7f_ffff};
    end else begin
      flags_o[FLAG_UF] = tiny && inexact;
      result_o = {sign_i, rounded};
    end
  end

  // The significand's top bit is implied by the exponent.
  logic unused_mant;
  assign unused_mant = mant_i[23];

endmodule
