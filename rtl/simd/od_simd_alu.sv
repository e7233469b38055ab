// od_simd_alu: packed SIMD and saturating ALU of the DSP extension (custom-1 table).
//
// Lanes: funct3 000 two signed halfwords, 001 four signed bytes, 010/011 halfword/byte shifts
// by rs2[3:0]/rs2[2:0] (sub 0..3) or by the rs2-field immediate (sub 4..7), the one amount
// applied to every lane, 100 saturating word add, subtract, absolute value and left shift,
// 101 CLIP.W, CLIPU.W and the rounding shifts SRAR.W (two's-complement rounding) and SRARC.W
// (convergent rounding), after "Scalable DSP Core Architecture Addressing Compiler
// Requirements", sections 2.2 and 2.3. Saturation clamps a lane to the largest or smallest
// value of its width; sat_o is set when any lane of a saturating or clamping operation was
// clamped (ADDS, SUBS, ABS, SLLS, ABSS.W, CLIP.W, CLIPU.W) and is 0 for every other operation.
// One 35-bit adder, cut into lanes by separator bits, serves add, subtract, absolute value,
// minimum and maximum at every lane width and the rounding increment of SRAR.W/SRARC.W.
// Reserved encodings are illegal in decode and give result_o = 0, sat_o = 0 here.
//
// Combinational (E1, one cycle: forwarding, shift and add fit in 2.5 ns); no handshake.
module od_simd_alu
  import od_pkg::*;
(
  // operation: funct3 and sub of the custom-1 encoding
  input  od_dsp_op_t  op_i,
  // register operands rs1 (a) and rs2 (b), after forwarding
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // rs2 field of the encoding: shift amount or clip width
  input  logic [4:0]  imm_i,
  // result for rd and saturation of any lane
  output logic [31:0] result_o,
  output logic        sat_o
);

  // funct3 of the custom-1 table.
  localparam logic [2:0] F3_HALF = 3'b000;
  localparam logic [2:0] F3_BYTE = 3'b001;
  localparam logic [2:0] F3_SHIFT_H = 3'b010;
  localparam logic [2:0] F3_SHIFT_B = 3'b011;
  localparam logic [2:0] F3_WORD = 3'b100;
  localparam logic [2:0] F3_CLIP = 3'b101;

  // sub of the lane arithmetic (funct3 000, 001); sub 0 is the wrapping add.
  localparam logic [2:0] LOP_SUB = 3'd1;
  localparam logic [2:0] LOP_ADDS = 3'd2;
  localparam logic [2:0] LOP_SUBS = 3'd3;
  localparam logic [2:0] LOP_ABS = 3'd4;
  localparam logic [2:0] LOP_MIN = 3'd5;
  localparam logic [2:0] LOP_MAX = 3'd6;
  localparam logic [2:0] LOP_PACK = 3'd7;

  // sub of the shifts (funct3 010, 011): [1:0] kind, [2] amount from the immediate.
  localparam logic [1:0] SOP_SLL = 2'd0;
  localparam logic [1:0] SOP_SRL = 2'd1;
  localparam logic [1:0] SOP_SRA = 2'd2;
  localparam logic [1:0] SOP_SLLS = 2'd3;

  // sub of the word operations (funct3 100) and of funct3 101.
  localparam logic [2:0] WOP_ADDS = 3'd0;
  localparam logic [2:0] WOP_SUBS = 3'd1;
  localparam logic [2:0] WOP_ABSS = 3'd2;
  localparam logic [2:0] WOP_SLLS = 3'd3;
  localparam logic [2:0] COP_CLIP = 3'd0;
  localparam logic [2:0] COP_CLIPU = 3'd1;
  localparam logic [2:0] COP_SRAR = 3'd2;
  localparam logic [2:0] COP_SRARC = 3'd3;

  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned NUM_HALVES = 2;

  // Result select, one-hot for every defined operation, zero for a reserved one.
  typedef enum logic [5:0] {
    RES_NONE   = 6'b00_0000,
    RES_ADDER  = 6'b00_0001,  // lane arithmetic and the rounding shifts
    RES_PACK   = 6'b00_0010,
    RES_SHIFTH = 6'b00_0100,
    RES_SHIFTB = 6'b00_1000,
    RES_SLLSW  = 6'b01_0000,
    RES_CLIP   = 6'b10_0000
  } res_sel_e;

  // ------------------------------------------------------------------------------------------
  // Operation decode
  // ------------------------------------------------------------------------------------------
  res_sel_e        res_sel;
  logic [2:0]      lane_cut;     // adder cut after byte k (bytes: all, halfwords: after 1)
  logic            add_sub;      // second operand inverted with a carry into every lane
  logic            add_sat;      // clamp a lane that overflowed
  logic            add_abs;      // lane result is |a|
  logic            add_min;
  logic            add_max;
  logic            add_round;    // operand x is the shifted rs1, carry-in the round bit
  logic            conv_round;   // round half to even (SRARC.W)
  logic            clip_uns;     // CLIPU.W

  always_comb begin
    res_sel = RES_NONE;
    lane_cut = 3'b000;
    add_sub = 1'b0;
    add_sat = 1'b0;
    add_abs = 1'b0;
    add_min = 1'b0;
    add_max = 1'b0;
    add_round = 1'b0;
    conv_round = 1'b0;
    clip_uns = 1'b0;
    unique case (op_i.funct3)
      F3_HALF, F3_BYTE: begin
        lane_cut = (op_i.funct3 == F3_BYTE) ? 3'b111 : 3'b010;
        res_sel = (op_i.sub == LOP_PACK) ? RES_PACK : RES_ADDER;
        add_sub = (op_i.sub == LOP_SUB) || (op_i.sub == LOP_SUBS) || (op_i.sub == LOP_ABS) ||
                  (op_i.sub == LOP_MIN) || (op_i.sub == LOP_MAX);
        add_sat = (op_i.sub == LOP_ADDS) || (op_i.sub == LOP_SUBS) || (op_i.sub == LOP_ABS);
        add_abs = (op_i.sub == LOP_ABS);
        add_min = (op_i.sub == LOP_MIN);
        add_max = (op_i.sub == LOP_MAX);
        if ((op_i.funct3 == F3_BYTE) && (op_i.sub == LOP_PACK)) begin
          res_sel = RES_NONE;
        end
      end
      F3_SHIFT_H: res_sel = RES_SHIFTH;
      F3_SHIFT_B: res_sel = RES_SHIFTB;
      F3_WORD: begin
        unique case (op_i.sub)
          WOP_ADDS: begin
            res_sel = RES_ADDER;
            add_sat = 1'b1;
          end
          WOP_SUBS: begin
            res_sel = RES_ADDER;
            add_sub = 1'b1;
            add_sat = 1'b1;
          end
          WOP_ABSS: begin
            res_sel = RES_ADDER;
            add_sub = 1'b1;
            add_sat = 1'b1;
            add_abs = 1'b1;
          end
          WOP_SLLS: res_sel = RES_SLLSW;
          default:  res_sel = RES_NONE;
        endcase
      end
      F3_CLIP: begin
        unique case (op_i.sub)
          COP_CLIP:  res_sel = RES_CLIP;
          COP_CLIPU: begin
            res_sel = RES_CLIP;
            clip_uns = 1'b1;
          end
          COP_SRAR:  begin
            res_sel = RES_ADDER;
            add_round = 1'b1;
          end
          COP_SRARC: begin
            res_sel = RES_ADDER;
            add_round = 1'b1;
            conv_round = 1'b1;
          end
          default:   res_sel = RES_NONE;
        endcase
      end
      default: res_sel = RES_NONE;
    endcase
  end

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
  assign rnd_inc = rnd_half & (!conv_round || rnd_sticky || rnd_q[0]);

  // ------------------------------------------------------------------------------------------
  // Lane-partitioned adder: x + (y or ~y) + carry, with separator bits between the bytes
  // ------------------------------------------------------------------------------------------
  logic [31:0] add_x;
  logic [31:0] add_y;
  logic [31:0] add_yi;        // y, inverted for a subtraction
  logic [34:0] ext_x;
  logic [34:0] ext_y;
  logic [34:0] ext_sum;
  logic [31:0] add_s;
  logic        add_cin;

  always_comb begin
    add_x = a_i;
    add_y = b_i;
    if (add_abs) begin
      add_x = '0;
      add_y = a_i;
    end else if (add_round) begin
      add_x = rnd_q;
      add_y = '0;
    end
  end

  assign add_yi = add_sub ? ~add_y : add_y;
  assign add_cin = add_sub | (add_round & rnd_inc);

  // A cut separator of 0/0 (add) absorbs the carry of the lane below; 1/1 (subtract) gives
  // the next lane its carry-in of one. An uncut separator of 1/0 passes the carry on.
  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_ext
    assign ext_x[9*k +: 8] = add_x[8*k +: 8];
    assign ext_y[9*k +: 8] = add_yi[8*k +: 8];
    if (k < NUM_BYTES - 1) begin : gen_sep
      assign ext_x[9*k + 8] = lane_cut[k] ? add_sub : 1'b1;
      assign ext_y[9*k + 8] = lane_cut[k] ? add_sub : 1'b0;
    end
  end

  assign ext_sum = ext_x + ext_y + {34'd0, add_cin};

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_sum
    assign add_s[8*k+:8] = ext_sum[9*k+:8];
  end

  // The sum bits at the separators are the lane carries, which saturation does not need.
  logic unused_sep_sum;
  assign unused_sep_sum = ^{ext_sum[26], ext_sum[17], ext_sum[8]};

  // Signed overflow at the top bit of every byte; a lane uses the value of its top byte.
  logic [NUM_BYTES-1:0] byte_ovf;
  logic [NUM_BYTES-1:0] lane_top;     // byte k is the top byte of its lane
  logic [NUM_BYTES-1:0] lane_ovf;     // per byte: its lane overflowed
  logic [NUM_BYTES-1:0] lane_less;    // per byte: a < b in its lane (from a - b)
  logic [NUM_BYTES-1:0] lane_a_neg;   // per byte: rs1 of its lane is negative
  logic [NUM_BYTES-1:0] lane_x_neg;   // per byte: operand x of its lane is negative
  logic [31:0]          arith_res;

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_byte_ovf
    assign byte_ovf[k] = (add_x[8*k+7] == add_yi[8*k+7]) && (add_s[8*k+7] != add_x[8*k+7]);
  end

  assign lane_top = {1'b1, lane_cut};

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_lane
    logic [1:0] top;  // index of the top byte of the lane of byte k
    always_comb begin
      if (lane_cut == 3'b111) begin
        top = 2'(k);
      end else if (lane_cut == 3'b010) begin
        top = 2'(k) | 2'd1;
      end else begin
        top = 2'd3;
      end
    end
    assign lane_ovf[k] = byte_ovf[top];
    assign lane_less[k] = add_s[8*top+7] ^ byte_ovf[top];
    assign lane_a_neg[k] = a_i[8*top+7];
    assign lane_x_neg[k] = add_x[8*top+7];

    // Saturation value of the byte: 0x7F/0xFF for the positive limit, 0x80/0x00 for the
    // negative one, the first of each pair in the top byte of the lane.
    logic [7:0] sat_pos;
    logic [7:0] sat_neg;
    logic [7:0] sat_val;
    assign sat_pos = (top == 2'(k)) ? 8'h7F : 8'hFF;
    assign sat_neg = (top == 2'(k)) ? 8'h80 : 8'h00;
    assign sat_val = lane_x_neg[k] ? sat_neg : sat_pos;

    always_comb begin
      arith_res[8*k+:8] = add_s[8*k+:8];
      if (add_abs) begin
        if (!lane_a_neg[k]) begin
          arith_res[8*k+:8] = a_i[8*k+:8];
        end else if (lane_ovf[k]) begin
          arith_res[8*k+:8] = sat_val;
        end
      end else if (add_min) begin
        arith_res[8*k+:8] = lane_less[k] ? a_i[8*k+:8] : b_i[8*k+:8];
      end else if (add_max) begin
        arith_res[8*k+:8] = lane_less[k] ? b_i[8*k+:8] : a_i[8*k+:8];
      end else if (add_sat && lane_ovf[k]) begin
        arith_res[8*k+:8] = sat_val;
      end
    end
  end

  logic arith_sat;
  assign arith_sat = add_sat && |(byte_ovf & lane_top);

  // ------------------------------------------------------------------------------------------
  // Lane shifters: one amount for every lane; no bit crosses a lane boundary
  // ------------------------------------------------------------------------------------------
  logic [3:0]            shamt_h;
  logic [2:0]            shamt_b;
  logic [31:0]           shift_h_res;
  logic [31:0]           shift_b_res;
  logic [NUM_HALVES-1:0] shift_h_ovf;
  logic [NUM_BYTES-1:0]  shift_b_ovf;

  assign shamt_h = op_i.sub[2] ? imm_i[3:0] : b_i[3:0];
  assign shamt_b = op_i.sub[2] ? imm_i[2:0] : b_i[2:0];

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
      unique case (op_i.sub[1:0])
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
      unique case (op_i.sub[1:0])
        SOP_SLL:  shift_b_res[8*k +: 8] = sll;
        SOP_SRL:  shift_b_res[8*k +: 8] = x >> shamt_b;
        SOP_SRA:  shift_b_res[8*k +: 8] = $unsigned($signed(x) >>> shamt_b);
        SOP_SLLS: shift_b_res[8*k +: 8] = !ovf ? sll : (x[7] ? 8'h80 : 8'h7F);
        default:  shift_b_res[8*k +: 8] = sll;
      endcase
    end
  end

  logic shift_slls;
  assign shift_slls = (op_i.sub[1:0] == SOP_SLLS);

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
  assign clip_ovf = clip_uns ? (clip_hi != 32'd0) :
                               ((clip_hi != 32'd0) && (clip_hi != clip_mask));

  always_comb begin
    clip_res = a_i;
    if (clip_ovf) begin
      if (!a_i[31]) begin
        clip_res = ~clip_mask;
      end else begin
        clip_res = clip_uns ? 32'd0 : clip_mask;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Result select (one-hot AND-OR)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    result_o = ({32{res_sel[0]}} & arith_res) |
               ({32{res_sel[1]}} & {b_i[15:0], a_i[15:0]}) |
               ({32{res_sel[2]}} & shift_h_res) |
               ({32{res_sel[3]}} & shift_b_res) |
               ({32{res_sel[4]}} & sllw_res) |
               ({32{res_sel[5]}} & clip_res);
    sat_o = (res_sel[0] & arith_sat) |
            (res_sel[2] & shift_slls & |shift_h_ovf) |
            (res_sel[3] & shift_slls & |shift_b_ovf) |
            (res_sel[4] & sllw_ovf) |
            (res_sel[5] & clip_ovf);
  end

`ifdef OD_ASSERT_ON
  // Combinational unit: immediate checks whenever an input changes.
  always_comb begin
    if (!$isunknown(op_i)) begin
      assert ($onehot0(res_sel))
      else $error("od_simd_alu: result select is not one-hot");
    end
    if (!$isunknown({op_i, a_i, b_i, imm_i})) begin
      assert (!$isunknown({result_o, sat_o}))
      else $error("od_simd_alu: unknown result with known inputs");
    end
  end
`endif

endmodule
