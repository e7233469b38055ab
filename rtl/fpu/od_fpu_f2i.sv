// od_fpu_f2i: FCVT.W.S and FCVT.WU.S (binary32 to 32-bit integer), E1 and E2.
//
// E1: the significand is placed at the integer's weight by a right shift of up to 33
// positions (magnitudes of 2^32 and above are out of range at once); the integer part, the
// round bit and the sticky bit give the round-up decision, and the range check is made on
// the magnitude before the increment: signed results must lie in [-2^31, 2^31 - 1], unsigned
// ones in [0, 2^32 - 1] (a negative value that rounds to 0 is valid and gives 0). E2: one
// 32-bit increment forms the result: magnitude + up, or for a negative value
// ~magnitude + !up, which equals -(magnitude + up). Out of range and NaN set NV and give the
// F extension's saturated values (NaN as positive overflow) without NX; otherwise NX is the
// inexactness of the rounding. Latency: E2 outputs are combinational from the registers
// loaded at the end of E1 (en_i).
module od_fpu_f2i
  import od_pkg::*;
  import od_fpu_pkg::*;
(
  input  logic        clk_i,
  // E1
  input  logic        en_i,
  input  od_fpu_op_e  op_i,
  input  od_fpu_rm_e  rm_i,
  input  logic [31:0] a_i,
  // E2
  output logic [31:0] result_o,
  output logic [4:0]  flags_o
);

  localparam int unsigned PlaceW = 24 + 33;
  localparam logic [7:0] ExpInt31 = 8'd158;  // biased exponent of 2^31
  localparam int unsigned MaxShift = 33;

  od_f32_t a;
  logic    op_signed;
  logic    sign;

  assign a = od_f32_unpack(a_i);
  assign op_signed = (op_i == FPU_CVT_W_S);
  // A NaN converts as a positive overflow.
  assign sign = a.sign && !a.nan;

  // ------------------------------------------------------------------------------------------
  // E1: alignment, round decision and range check
  // ------------------------------------------------------------------------------------------
  logic              too_big;    // magnitude >= 2^32, infinity or NaN
  logic              too_small;  // magnitude < 2^-2: only the sticky bit remains
  logic [7:0]        shift_full;
  logic [PlaceW-1:0] placed;
  logic [31:0]       mag;
  logic              rnd;
  logic              stk;
  logic              up;

  assign too_big = (a.exp > ExpInt31);
  assign shift_full = ExpInt31 - a.exp;
  assign too_small = !too_big && (shift_full > 8'(MaxShift));
  assign placed = {a.mant, {(PlaceW - 24) {1'b0}}} >> shift_full[5:0];
  assign mag = too_small ? 32'd0 : placed[PlaceW-1-:32];
  assign rnd = !too_small && placed[PlaceW-33];
  assign stk = too_small ? (a.mant != '0) : (placed[PlaceW-34:0] != '0);
  assign up = od_fpu_round_up(rm_i, sign, mag[0], rnd, stk);

  logic        invalid;
  logic [31:0] saturated;

  // A value with fraction bits is below 2^23 in magnitude, so the increment never carries a
  // magnitude across the range limits 2^31 and 2^32: only a negative value that rounds to a
  // nonzero magnitude (unsigned results) needs the round-up bit.
  always_comb begin
    if (too_big) begin
      invalid = 1'b1;
    end else if (op_signed) begin
      invalid = mag[31] && (!sign || (mag[30:0] != '0));
    end else begin
      invalid = sign && ((mag != '0) || up);
    end
  end

  always_comb begin
    if (op_signed) begin
      saturated = sign ? 32'h8000_0000 : 32'h7fff_ffff;
    end else begin
      saturated = sign ? 32'h0000_0000 : 32'hffff_ffff;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1 -> E2 registers (datapath: enable, no reset)
  // ------------------------------------------------------------------------------------------
  logic [31:0] operand_q;
  logic        carry_q;
  logic        invalid_q;
  logic        inexact_q;
  logic [31:0] saturated_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      operand_q <= sign ? ~mag : mag;
      carry_q <= sign ? !up : up;
      invalid_q <= invalid;
      inexact_q <= rnd || stk;
      saturated_q <= saturated;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: increment and result selection
  // ------------------------------------------------------------------------------------------
  always_comb begin
    flags_o = '0;
    if (invalid_q) begin
      result_o = saturated_q;
      flags_o[FLAG_NV] = 1'b1;
    end else begin
      result_o = operand_q + 32'(carry_q);
      flags_o[FLAG_NX] = inexact_q;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{a.zero, a.inf, a.snan, shift_full[7:6]};

endmodule
