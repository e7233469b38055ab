// od_simd_shift: shifts, saturating shifts, clamps and the rounding-shift operands of the SIMD
// ALU (custom-1). Lane shifts of funct3 010/011 (SLL, SRL, SRA, SLLS on halfword or byte
// lanes, the amount from rs2[3:0]/rs2[2:0] or, for sub 4..7, the rs2-field immediate, one
// amount for every lane), SLLS.W by rs2[4:0], CLIP.W to [-2^n, 2^n - 1] and CLIPU.W to
// [0, 2^n - 1] with n the rs2 field, and for the rounding shifts the shifted rs1 with its
// increment of two's-complement or convergent rounding: word (SRAR.W, SRARC.W) and per
// halfword lane (SRARI.H, SRARCI.H), which the SIMD ALU's adder sums. Every result is formed;
// the SIMD ALU selects one. Saturation clamps to the largest or smallest value of the lane
// (section 2.2, Saturation, and 2.3 of "Scalable DSP Core Architecture Addressing Compiler
// Requirements"); the *_sat_o and *_ovf_o outputs flag a clamped lane.
// No adder of operand width: barrel shifters and equality compares only, so the rounding
// operands leave room for the ALU's adder behind them in E1.
// Combinational; no handshake.
module od_simd_shift (
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // sub field of the custom-1 encoding: [1:0] shift kind, [2] amount from the immediate
  input  logic [2:0]  sub_i,
  // register operands rs1 (a) and rs2 (b), after forwarding
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // rs2 field of the encoding: shift amount, clip width or rounding shift amount
  input  logic [4:0]  imm_i,
  // variant selects from the SIMD ALU's decode
  input  logic        clip_uns_i,      // CLIPU.W (else CLIP.W)
  input  logic        conv_round_i,    // round half to even (SRARC.W, SRARCI.H)
  // lane shifts (funct3 010 halfwords, 011 bytes) and their saturation (SLLS lanes clamped)
  output logic [31:0] shift_h_o,
  output logic        shift_h_sat_o,
  output logic [31:0] shift_b_o,
  output logic        shift_b_sat_o,
  // SLLS.W and its saturation
  output logic [31:0] sllw_o,
  output logic        sllw_ovf_o,
  // CLIP.W, CLIPU.W and their clamp
  output logic [31:0] clip_o,
  output logic        clip_ovf_o,
  // rounding shifts: rs1 >>> n and the round increment, word and per halfword lane
  output logic [31:0] rnd_q_o,
  output logic        rnd_inc_o,
  output logic [31:0] lround_q_o,
  output logic [1:0]  lround_inc_o
);

  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned NUM_HALVES = 2;

  // sub of the shifts (funct3 010, 011): [1:0] kind, [2] amount from the immediate.
  localparam logic [1:0] SOP_SLL = 2'd0;
  localparam logic [1:0] SOP_SRL = 2'd1;
  localparam logic [1:0] SOP_SRA = 2'd2;
  localparam logic [1:0] SOP_SLLS = 2'd3;

  // ------------------------------------------------------------------------------------------
  // Rounding shift: q = rs1 >>> n and the increment of two's-complement or convergent rounding
  // (adding 2^(n-1) before the shift equals adding bit n-1 after it; the sum cannot overflow)
  // ------------------------------------------------------------------------------------------
  logic [31:0] rnd_q;
  logic [31:0] rnd_low_mask;   // bits below n
  logic        rnd_half;       // bit n-1 of rs1
  logic        rnd_sticky;     // any bit below n-1
  logic        rnd_inc;

  assign rnd_q = $unsigned($signed(a_i) >>> imm_i);
  assign rnd_low_mask = ~(32'hFFFF_FFFF << imm_i);
  assign rnd_half = |(a_i & rnd_low_mask & ~(rnd_low_mask >> 1));
  assign rnd_sticky = |(a_i & (rnd_low_mask >> 1));
  assign rnd_inc = rnd_half & (!conv_round_i || rnd_sticky || rnd_q[0]);

  // The same per halfword lane by rs2-field[3:0] (SRARI.H, SRARCI.H); each lane's increment is
  // the carry-in of its lane of the adder.
  logic [31:0]           lround_q;
  logic [NUM_HALVES-1:0] lround_inc;

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_lround
    logic [15:0] x;
    logic [15:0] q;
    logic [15:0] low_mask;
    logic        half;
    logic        sticky;
    assign x = a_i[16*h+:16];
    assign q = $unsigned($signed(x) >>> imm_i[3:0]);
    assign low_mask = ~(16'hFFFF << imm_i[3:0]);
    assign half = |(x & low_mask & ~(low_mask >> 1));
    assign sticky = |(x & (low_mask >> 1));
    assign lround_q[16*h+:16] = q;
    assign lround_inc[h] = half & (!conv_round_i || sticky || q[0]);
  end

  // ------------------------------------------------------------------------------------------
  // Lane shifters: one amount for every lane; no bit crosses a lane boundary
  // ------------------------------------------------------------------------------------------
  logic [3:0]            shamt_h;
  logic [2:0]            shamt_b;
  logic [31:0]           shift_h_res;
  logic [31:0]           shift_b_res;
  logic [NUM_HALVES-1:0] shift_h_ovf;
  logic [NUM_BYTES-1:0]  shift_b_ovf;

  assign shamt_h = sub_i[2] ? imm_i[3:0] : b_i[3:0];
  assign shamt_b = sub_i[2] ? imm_i[2:0] : b_i[2:0];

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_shift_h
    logic [15:0] x;
    logic [15:0] sll;
    logic [15:0] top_mask;   // the shamt + 1 top bits, which must all equal the sign
    logic        ovf;
    assign x = a_i[16*h +: 16];
    assign sll = x << shamt_h;
    assign top_mask = ~(16'hFFFF >> ({1'b0, shamt_h} + 5'd1));
    assign ovf = ((x & top_mask) != 16'd0) && ((x & top_mask) != top_mask);
    assign shift_h_ovf[h] = ovf;
    always_comb begin
      unique case (sub_i[1:0])
        SOP_SLL:  shift_h_res[16*h +: 16] = sll;
        SOP_SRL:  shift_h_res[16*h +: 16] = x >> shamt_h;
        SOP_SRA:  shift_h_res[16*h +: 16] = $unsigned($signed(x) >>> shamt_h);
        SOP_SLLS: shift_h_res[16*h +: 16] = !ovf ? sll : (x[15] ? 16'h8000 : 16'h7FFF);
        default:  shift_h_res[16*h +: 16] = sll;
      endcase
    end
  end

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_shift_b
    logic [7:0] x;
    logic [7:0] sll;
    logic [7:0] top_mask;
    logic       ovf;
    assign x = a_i[8*k +: 8];
    assign sll = x << shamt_b;
    assign top_mask = ~(8'hFF >> ({1'b0, shamt_b} + 4'd1));
    assign ovf = ((x & top_mask) != 8'd0) && ((x & top_mask) != top_mask);
    assign shift_b_ovf[k] = ovf;
    always_comb begin
      unique case (sub_i[1:0])
        SOP_SLL:  shift_b_res[8*k +: 8] = sll;
        SOP_SRL:  shift_b_res[8*k +: 8] = x >> shamt_b;
        SOP_SRA:  shift_b_res[8*k +: 8] = $unsigned($signed(x) >>> shamt_b);
        SOP_SLLS: shift_b_res[8*k +: 8] = !ovf ? sll : (x[7] ? 8'h80 : 8'h7F);
        default:  shift_b_res[8*k +: 8] = sll;
      endcase
    end
  end

  logic shift_slls;
  assign shift_slls = (sub_i[1:0] == SOP_SLLS);

  // SLLS.W by rs2[4:0].
  logic [31:0] sllw;
  logic [31:0] sllw_mask;
  logic        sllw_ovf;
  logic [31:0] sllw_res;

  assign sllw = a_i << b_i[4:0];
  assign sllw_mask = ~(32'hFFFF_FFFF >> ({1'b0, b_i[4:0]} + 6'd1));
  assign sllw_ovf = ((a_i & sllw_mask) != 32'd0) && ((a_i & sllw_mask) != sllw_mask);
  assign sllw_res = !sllw_ovf ? sllw : (a_i[31] ? 32'h8000_0000 : 32'h7FFF_FFFF);

  // ------------------------------------------------------------------------------------------
  // CLIP.W to [-2^n, 2^n - 1] and CLIPU.W to [0, 2^n - 1]: rs1 fits when its bits [31:n] are
  // all equal (CLIP) or all zero (CLIPU)
  // ------------------------------------------------------------------------------------------
  logic [31:0] clip_mask;   // bits n and above; also the value -2^n
  logic [31:0] clip_hi;
  logic        clip_ovf;
  logic [31:0] clip_res;

  assign clip_mask = 32'hFFFF_FFFF << imm_i;
  assign clip_hi = a_i & clip_mask;
  assign clip_ovf = clip_uns_i ? (clip_hi != 32'd0) :
                                 ((clip_hi != 32'd0) && (clip_hi != clip_mask));

  always_comb begin
    clip_res = a_i;
    if (clip_ovf) begin
      if (!a_i[31]) begin
        clip_res = ~clip_mask;
      end else begin
        clip_res = clip_uns_i ? 32'd0 : clip_mask;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------
  assign shift_h_o = shift_h_res;
  assign shift_h_sat_o = shift_slls & |shift_h_ovf;
  assign shift_b_o = shift_b_res;
  assign shift_b_sat_o = shift_slls & |shift_b_ovf;
  assign sllw_o = sllw_res;
  assign sllw_ovf_o = sllw_ovf;
  assign clip_o = clip_res;
  assign clip_ovf_o = clip_ovf;
  assign rnd_q_o = rnd_q;
  assign rnd_inc_o = rnd_inc;
  assign lround_q_o = lround_q;
  assign lround_inc_o = lround_inc;

`ifdef OD_ASSERT_ON
  // Known inputs give known results.
  logic [198:0] results;  // every output
  logic         in_known;   // every input is known
  logic         out_known;  // every output is known
  assign results = {
    shift_h_o,
    shift_h_sat_o,
    shift_b_o,
    shift_b_sat_o,
    sllw_o,
    sllw_ovf_o,
    clip_o,
    clip_ovf_o,
    rnd_q_o,
    rnd_inc_o,
    lround_q_o,
    lround_inc_o
  };
  assign in_known = !$isunknown({sub_i, a_i, b_i, imm_i, clip_uns_i, conv_round_i});
  assign out_known = !$isunknown(results);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_simd_shift: unknown result with known inputs");
`endif

endmodule
