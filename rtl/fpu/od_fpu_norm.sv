// od_fpu_norm: normalization of the unnormalized sum, in W, ahead of the rounding.
//
// Takes the magnitude of the sum from E2 (od_fpu_fma, window bit SUM_W-1 at biased exponent
// etop) with the shift predicted by the leading-zero anticipator, which is the exact shift or
// one position off in either direction and never more than etop - 1. The sum is shifted left
// into a window with one spare bit on top; the leading one then sits at the spare bit (shift
// one less), at the top (exact), or one below (one more, unless the limit was reached: a
// subnormal result). Three alignments of significand, round, guard and sticky bits are
// selected by those two bits, with the exponent etop - shift + 1, etop - shift or
// etop - shift - 1 (0 when the significand's top bit is clear: subnormal or zero). An exact
// zero takes the zero sign. Timing: the shift, one 3:1 selection and the sticky OR tree; the
// exponent subtraction runs beside the shift. Combinational.
module od_fpu_norm
  import od_fpu_pkg::*;
(
  // E2 -> W: unnormalized sum
  input  logic [SUM_W-1:0]   sum_i,
  input  logic [SHIFT_W-1:0] shift_i,
  input  logic               limited_i,
  input  logic [ETOP_W-1:0]  etop_i,
  input  logic               sign_i,
  input  logic               zero_sign_i,
  // W: normalized result for od_fpu_round
  output logic [23:0]        mant_o,      // significand (bit 23 clear: subnormal or zero)
  output logic               rnd_o,       // round bit
  output logic               grd_o,       // bit below the round bit
  output logic               stk_o,       // OR of all lower bits
  output logic [ETOP_W-1:0]  exp_o,       // biased exponent (0: subnormal, >= 255: overflow)
  output logic               sign_o
);

  localparam int unsigned WinW = SUM_W + 1;  // shifted window with the spare top bit
  localparam int unsigned Top = WinW - 1;

  logic [WinW-1:0]   win;
  logic [ETOP_W-1:0] exp_exact;
  logic [ETOP_W-1:0] exp_less;  // the shift was one too large
  logic [ETOP_W-1:0] exp_more;  // one more shift needed
  logic              stk_more;
  logic              stk_exact;
  logic              stk_less;

  assign win = {1'b0, sum_i} << shift_i;
  assign exp_exact = etop_i - ETOP_W'(shift_i);
  assign exp_less = exp_exact + ETOP_W'(1);
  assign exp_more = exp_exact - ETOP_W'(1);
  assign stk_more = |win[Top-28:0];
  assign stk_exact = stk_more || win[Top-27];
  assign stk_less = stk_exact || win[Top-26];

  always_comb begin
    if (win[Top]) begin
      mant_o = win[Top-:24];
      rnd_o = win[Top-24];
      grd_o = win[Top-25];
      stk_o = stk_less;
      exp_o = exp_less;
    end else if (win[Top-1] || limited_i) begin
      mant_o = win[Top-1-:24];
      rnd_o = win[Top-25];
      grd_o = win[Top-26];
      stk_o = stk_exact;
      exp_o = win[Top-1] ? exp_exact : '0;
    end else begin
      mant_o = win[Top-2-:24];
      rnd_o = win[Top-26];
      grd_o = win[Top-27];
      stk_o = stk_more;
      exp_o = win[Top-2] ? exp_more : '0;
    end
  end

  assign sign_o = (sum_i == '0) ? zero_sign_i : sign_i;

endmodule
