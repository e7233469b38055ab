// od_fpu_pkg: definitions shared by the modules of the FPU.
//
// Rounding modes (the frm encoding of the F extension), the fflags bit positions, the
// canonical NaN, the unpacked view of a binary32 operand and the round-up decision. The
// rounding window (SUM_W bits) is the intermediate format that every rounded operation hands
// to the shared adder in E2 (od_fpu_fma), normalization and rounding in W (od_fpu_norm,
// od_fpu_round): an unsigned magnitude whose bit SUM_W-1 has the biased exponent etop. No
// logic; no latency.
package od_fpu_pkg;

  // Rounding modes as encoded in frm and the instruction's rm field (7 = dynamic is resolved
  // by the core; 5 and 6 are reserved and never reach the FPU).
  typedef enum logic [2:0] {
    RM_RNE = 3'd0,  // round to nearest, ties to even
    RM_RTZ = 3'd1,  // round towards zero
    RM_RDN = 3'd2,  // round down (towards -infinity)
    RM_RUP = 3'd3,  // round up (towards +infinity)
    RM_RMM = 3'd4   // round to nearest, ties to max magnitude
  } od_fpu_rm_e;

  // fflags bit positions.
  localparam int unsigned FLAG_NX = 0;  // inexact
  localparam int unsigned FLAG_UF = 1;  // underflow
  localparam int unsigned FLAG_OF = 2;  // overflow
  localparam int unsigned FLAG_DZ = 3;  // divide by zero
  localparam int unsigned FLAG_NV = 4;  // invalid operation

  localparam logic [31:0] F32_CANON_NAN = 32'h7fc0_0000;
  localparam logic [7:0] F32_EXP_MAX = 8'hff;
  localparam int unsigned F32_BIAS = 127;

  // Rounding window: SUM_W-bit magnitude, SHIFT_W-bit normalization shift, ETOP_W-bit biased
  // exponent of the window's top bit (never below 1).
  localparam int unsigned SUM_W = 78;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned ETOP_W = 10;

  // Unpacked binary32 operand. exp is the effective biased exponent (1 for zeros and
  // subnormals), mant the significand with the hidden bit in bit 23.
  typedef struct packed {
    logic        sign;
    logic [7:0]  exp;
    logic [23:0] mant;
    logic        zero;
    logic        inf;
    logic        nan;
    logic        snan;
  } od_f32_t;

  function automatic od_f32_t od_f32_unpack(input logic [31:0] x);
    od_f32_t u;
    logic    exp_zero;
    logic    exp_max;
    logic    frac_zero;
    exp_zero = (x[30:23] == 8'h00);
    exp_max = (x[30:23] == F32_EXP_MAX);
    frac_zero = (x[22:0] == 23'd0);
    u.sign = x[31];
    u.exp = exp_zero ? 8'd1 : x[30:23];
    u.mant = {!exp_zero, x[22:0]};
    u.zero = exp_zero && frac_zero;
    u.inf = exp_max && frac_zero;
    u.nan = exp_max && !frac_zero;
    u.snan = exp_max && !frac_zero && !x[22];
    return u;
  endfunction

  // Round-up decision at the result's least significant bit: lsb is that bit, rnd the bit
  // below it and stk the OR of all lower bits.
  function automatic logic od_fpu_round_up(input od_fpu_rm_e rm, input logic sign,
                                           input logic lsb, input logic rnd, input logic stk);
    logic up;
    unique case (rm)
      RM_RNE: up = rnd && (stk || lsb);
      RM_RTZ: up = 1'b0;
      RM_RDN: up = sign && (rnd || stk);
      RM_RUP: up = !sign && (rnd || stk);
      default: up = rnd;  // RM_RMM
    endcase
    return up;
  endfunction

endpackage
