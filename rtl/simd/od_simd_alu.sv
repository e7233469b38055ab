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
// SEL.B (funct3 001 sub 7) takes byte i from rs1 where lmask_i[i] is set, else from rs2.
// The shifts, SLLS.W, the clamps and the rounding-shift operands are formed in od_simd_shift,
// the conversions, absolute differences and packs in od_simd_conv; this module decodes,
// adds and selects.
// Reserved encodings are illegal in decode and give result_o = 0, sat_o = 0 here.
//
// Combinational (E1, one cycle: forwarding, shift and add fit in 2.5 ns); no handshake.
module od_simd_alu
  import od_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic        clk_i,
  input  logic        rst_ni,
  // operation: funct3 and sub of the custom-1 encoding
  input  od_dsp_op_t  op_i,
  // register operands rs1 (a) and rs2 (b), after forwarding
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // rs2 field of the encoding: shift amount or clip width
  input  logic [4:0]  imm_i,
  // lane mask f4..f7 of the branch file (SEL.B), f4 in bit 0
  input  logic [3:0]  lmask_i,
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

  // sub of the word operations (funct3 100) and of funct3 101.
  localparam logic [2:0] WOP_ADDS = 3'd0;
  localparam logic [2:0] WOP_SUBS = 3'd1;
  localparam logic [2:0] WOP_ABSS = 3'd2;
  localparam logic [2:0] WOP_SLLS = 3'd3;
  localparam logic [2:0] COP_CLIP = 3'd0;
  localparam logic [2:0] COP_CLIPU = 3'd1;
  localparam logic [2:0] COP_SRAR = 3'd2;
  localparam logic [2:0] COP_SRARC = 3'd3;
  localparam logic [2:0] WOP_CLS = 3'd4;
  localparam logic [2:0] WOP_UNPK = 3'd5;
  localparam logic [2:0] WOP_NARS = 3'd6;
  localparam logic [2:0] WOP_NARSU = 3'd7;
  localparam logic [2:0] COP_SRARI_H = 3'd4;
  localparam logic [2:0] COP_SRARCI_H = 3'd5;
  localparam logic [2:0] COP_NARS_HB = 3'd6;
  localparam logic [2:0] COP_NARSU_HB = 3'd7;

  // funct3 110 (halfword exchange, halving, difference) and 111 (unsigned bytes, packs).
  localparam logic [2:0] F3_HX = 3'b110;
  localparam logic [2:0] F3_BX = 3'b111;
  localparam logic [2:0] XOP_ASX = 3'd0;
  localparam logic [2:0] XOP_SAX = 3'd1;
  localparam logic [2:0] XOP_ASXS = 3'd2;
  localparam logic [2:0] XOP_SAXS = 3'd3;
  localparam logic [2:0] XOP_HADD = 3'd4;
  localparam logic [2:0] XOP_HSUB = 3'd5;
  localparam logic [2:0] XOP_ABSD = 3'd6;
  localparam logic [2:0] UOP_ADDUS = 3'd0;
  localparam logic [2:0] UOP_SUBUS = 3'd1;
  localparam logic [2:0] UOP_MINU = 3'd2;
  localparam logic [2:0] UOP_MAXU = 3'd3;
  localparam logic [2:0] UOP_ABSDU = 3'd4;
  localparam logic [2:0] UOP_PACKHH = 3'd5;
  localparam logic [2:0] UOP_PACKHL = 3'd6;
  localparam logic [2:0] UOP_PACKLH = 3'd7;

  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned NUM_HALVES = 2;

  // Result select, one-hot for every defined operation, zero for a reserved one.
  typedef enum logic [11:0] {
    RES_NONE   = 12'b0000_0000_0000,
    RES_ADDER  = 12'b0000_0000_0001,  // lane arithmetic and the rounding shifts
    RES_PACK   = 12'b0000_0000_0010,
    RES_SHIFTH = 12'b0000_0000_0100,
    RES_SHIFTB = 12'b0000_0000_1000,
    RES_SLLSW  = 12'b0000_0001_0000,
    RES_CLIP   = 12'b0000_0010_0000,
    RES_HALVE  = 12'b0000_0100_0000,  // HADD.H, HSUB.H: the adder's 17-bit lanes halved
    RES_ABSD   = 12'b0000_1000_0000,
    RES_CLS    = 12'b0001_0000_0000,
    RES_UNPK   = 12'b0010_0000_0000,
    RES_NARROW = 12'b0100_0000_0000,
    RES_SEL    = 12'b1000_0000_0000   // SEL.B
  } res_sel_e;

  // Variant of the packs (RES_PACK): halves of rs1 and rs2 taken.
  typedef enum logic [1:0] {
    PACK_LL = 2'd0,
    PACK_HH = 2'd1,
    PACK_HL = 2'd2,  // {rs2.h0, rs1.h1}
    PACK_LH = 2'd3   // {rs2.h1, rs1.h0}
  } pack_e;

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
  logic [1:0]      lane_sub;     // per halfword lane: subtract (exchange forms)
  logic            add_xchg;     // second operand with its halves exchanged
  logic            lane_round;   // per-lane rounding shift (SRARI.H, SRARCI.H)
  logic            add_uns;      // unsigned byte lanes: saturate on the lane carry
  pack_e           pack_sel;
  logic            absd_bytes;   // ABSDU.B (else ABSD.H)
  logic            narrow_bytes; // NARS.HB, NARSU.HB (else the word forms)
  logic            narrow_uns;   // unsigned saturation of a narrowing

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
    lane_sub = 2'b00;
    add_xchg = 1'b0;
    lane_round = 1'b0;
    add_uns = 1'b0;
    pack_sel = PACK_LL;
    absd_bytes = 1'b0;
    narrow_bytes = 1'b0;
    narrow_uns = 1'b0;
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
          res_sel = RES_SEL;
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
          WOP_CLS:  res_sel = RES_CLS;
          WOP_UNPK: res_sel = RES_UNPK;
          WOP_NARS, WOP_NARSU: begin
            res_sel = RES_NARROW;
            narrow_uns = (op_i.sub == WOP_NARSU);
          end
        endcase
      end
      F3_CLIP: begin
        unique case (op_i.sub)
          COP_CLIP:  res_sel = RES_CLIP;
          COP_CLIPU: begin
            res_sel = RES_CLIP;
            clip_uns = 1'b1;
          end
          COP_SRAR: begin
            res_sel = RES_ADDER;
            add_round = 1'b1;
          end
          COP_SRARC: begin
            res_sel = RES_ADDER;
            add_round = 1'b1;
            conv_round = 1'b1;
          end
          COP_SRARI_H, COP_SRARCI_H: begin
            res_sel = RES_ADDER;
            lane_cut = 3'b010;
            lane_round = 1'b1;
            conv_round = (op_i.sub == COP_SRARCI_H);
          end
          COP_NARS_HB, COP_NARSU_HB: begin
            res_sel = RES_NARROW;
            narrow_bytes = 1'b1;
            narrow_uns = (op_i.sub == COP_NARSU_HB);
          end
        endcase
      end
      F3_HX: begin
        lane_cut = 3'b010;
        res_sel = RES_ADDER;
        unique case (op_i.sub)
          XOP_ASX, XOP_ASXS: begin
            add_xchg = 1'b1;
            lane_sub = 2'b01;
            add_sat = (op_i.sub == XOP_ASXS);
          end
          XOP_SAX, XOP_SAXS: begin
            add_xchg = 1'b1;
            lane_sub = 2'b10;
            add_sat = (op_i.sub == XOP_SAXS);
          end
          XOP_HADD: res_sel = RES_HALVE;
          XOP_HSUB: begin
            res_sel = RES_HALVE;
            add_sub = 1'b1;
          end
          XOP_ABSD: res_sel = RES_ABSD;
          default:  res_sel = RES_NONE;
        endcase
      end
      default: begin  // F3_BX
        lane_cut = 3'b111;
        unique case (op_i.sub)
          UOP_ADDUS: begin
            res_sel = RES_ADDER;
            add_uns = 1'b1;
          end
          UOP_SUBUS: begin
            res_sel = RES_ADDER;
            add_sub = 1'b1;
            add_uns = 1'b1;
          end
          UOP_MINU, UOP_MAXU: begin
            res_sel = RES_ADDER;
            add_sub = 1'b1;
            add_min = (op_i.sub == UOP_MINU);
            add_max = (op_i.sub == UOP_MAXU);
          end
          UOP_ABSDU: begin
            res_sel = RES_ABSD;
            absd_bytes = 1'b1;
          end
          UOP_PACKHH: begin
            res_sel = RES_PACK;
            pack_sel = PACK_HH;
          end
          UOP_PACKHL: begin
            res_sel = RES_PACK;
            pack_sel = PACK_HL;
          end
          UOP_PACKLH: begin
            res_sel = RES_PACK;
            pack_sel = PACK_LH;
          end
        endcase
      end
    endcase
  end

  // Unsigned lane compare of MINU.B/MAXU.B from the same subtraction.
  logic lane_unsigned;
  assign lane_unsigned = (op_i.funct3 == F3_BX);

  // ------------------------------------------------------------------------------------------
  // Shifts, saturating shifts, clamps and the rounding-shift operands of the adder
  // ------------------------------------------------------------------------------------------
  logic [31:0]           rnd_q;         // rs1 >>> n (SRAR.W, SRARC.W)
  logic                  rnd_inc;       // its rounding increment
  logic [31:0]           lround_q;      // each halfword lane >>> n (SRARI.H, SRARCI.H)
  logic [NUM_HALVES-1:0] lround_inc;    // the rounding increment of each lane
  logic [31:0]           shift_h_res;
  logic                  shift_h_sat;
  logic [31:0]           shift_b_res;
  logic                  shift_b_sat;
  logic [31:0]           sllw_res;
  logic                  sllw_ovf;
  logic [31:0]           clip_res;
  logic                  clip_ovf;

  od_simd_shift u_shift (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .sub_i         (op_i.sub),
    .a_i           (a_i),
    .b_i           (b_i),
    .imm_i         (imm_i),
    .clip_uns_i    (clip_uns),
    .conv_round_i  (conv_round),
    .shift_h_o     (shift_h_res),
    .shift_h_sat_o (shift_h_sat),
    .shift_b_o     (shift_b_res),
    .shift_b_sat_o (shift_b_sat),
    .sllw_o        (sllw_res),
    .sllw_ovf_o    (sllw_ovf),
    .clip_o        (clip_res),
    .clip_ovf_o    (clip_ovf),
    .rnd_q_o       (rnd_q),
    .rnd_inc_o     (rnd_inc),
    .lround_q_o    (lround_q),
    .lround_inc_o  (lround_inc)
  );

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
  logic [NUM_BYTES-1:0] byte_inv;    // byte of y inverted (subtracting lane)
  logic [NUM_BYTES-1:0] byte_cin;    // carry-in of a byte that starts a lane

  always_comb begin
    add_x = a_i;
    add_y = b_i;
    if (add_abs) begin
      add_x = '0;
      add_y = a_i;
    end else if (add_round) begin
      add_x = rnd_q;
      add_y = '0;
    end else if (lane_round) begin
      add_x = lround_q;
      add_y = '0;
    end else if (add_xchg) begin
      add_y = {b_i[15:0], b_i[31:16]};
    end
  end

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_inv
    assign byte_inv[k] = add_sub | lane_sub[k/2];
    assign add_yi[8*k+:8] = byte_inv[k] ? ~add_y[8*k+:8] : add_y[8*k+:8];
    assign byte_cin[k] = byte_inv[k] | (lane_round & lround_inc[k/2]);
  end

  assign add_cin = byte_cin[0] | (add_round & rnd_inc);

  // A cut separator of 0/0 absorbs the carry of the lane below; 1/1 gives the next lane a
  // carry-in of one (a subtracting lane, or the rounding increment of a lane). An uncut
  // separator of 1/0 passes the carry on.
  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_ext
    assign ext_x[9*k +: 8] = add_x[8*k +: 8];
    assign ext_y[9*k +: 8] = add_yi[8*k +: 8];
    if (k < NUM_BYTES - 1) begin : gen_sep
      assign ext_x[9*k + 8] = lane_cut[k] ? byte_cin[k+1] : 1'b1;
      assign ext_y[9*k + 8] = lane_cut[k] ? byte_cin[k+1] : 1'b0;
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

  logic [NUM_BYTES-1:0] byte_cout;    // carry out of the top bit of every byte
  logic [NUM_BYTES-1:0] byte_uovf;    // unsigned byte lane left its range

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_byte_ovf
    logic x7;
    logic y7;
    logic c7;  // carry into bit 7 of the byte
    assign x7 = add_x[8*k+7];
    assign y7 = add_yi[8*k+7];
    assign c7 = add_s[8*k+7] ^ x7 ^ y7;
    assign byte_ovf[k] = (x7 == y7) && (add_s[8*k+7] != x7);
    assign byte_cout[k] = (x7 & y7) | (c7 & (x7 ^ y7));
    assign byte_uovf[k] = add_sub ? !byte_cout[k] : byte_cout[k];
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
    assign lane_less[k] = lane_unsigned ? !byte_cout[top] : (add_s[8*top+7] ^ byte_ovf[top]);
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
      end else if (add_uns && byte_uovf[k]) begin
        arith_res[8*k+:8] = add_sub ? 8'h00 : 8'hFF;
      end
    end
  end

  logic arith_sat;
  assign arith_sat = (add_sat && |(byte_ovf & lane_top)) || (add_uns && |byte_uovf);

  // HADD.H, HSUB.H: the exact 17-bit lane value is {sign, sum}, its sign the sum's top bit
  // corrected by the lane overflow; halving drops bit 0.
  logic [31:0] halve_res;

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_halve
    assign halve_res[16*h+:16] = {add_s[16*h+15] ^ byte_ovf[2*h+1], add_s[16*h+15:16*h+1]};
  end

  // ------------------------------------------------------------------------------------------
  // Conversions, absolute differences and packs
  // ------------------------------------------------------------------------------------------
  logic [31:0] absd_h;
  logic [31:0] absd_b;
  logic [31:0] cls_res;
  logic [31:0] unpk_res;
  logic [31:0] narrow_res;
  logic [3:0]  narrow_clamp;
  logic [31:0] pack_res;

  od_simd_conv u_conv (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .a_i            (a_i),
    .b_i            (b_i),
    .imm_i          (imm_i[1:0]),
    .pack_sel_i     (pack_sel),
    .narrow_bytes_i (narrow_bytes),
    .narrow_uns_i   (narrow_uns),
    .absd_h_o       (absd_h),
    .absd_b_o       (absd_b),
    .cls_o          (cls_res),
    .unpk_o         (unpk_res),
    .narrow_o       (narrow_res),
    .narrow_clamp_o (narrow_clamp),
    .pack_o         (pack_res)
  );

  // SEL.B: a byte multiplexer per lane under the lane mask.
  logic [31:0] sel_res;

  for (genvar i = 0; i < NUM_BYTES; i++) begin : gen_sel
    assign sel_res[8*i+7:8*i] = lmask_i[i] ? a_i[8*i+7:8*i] : b_i[8*i+7:8*i];
  end

  // ------------------------------------------------------------------------------------------
  // Result select (one-hot AND-OR)
  // ------------------------------------------------------------------------------------------
  always_comb begin
    result_o = ({32{res_sel[0]}} & arith_res) |
               ({32{res_sel[1]}} & pack_res) |
               ({32{res_sel[2]}} & shift_h_res) |
               ({32{res_sel[3]}} & shift_b_res) |
               ({32{res_sel[4]}} & sllw_res) |
               ({32{res_sel[5]}} & clip_res) |
               ({32{res_sel[6]}} & halve_res) |
               ({32{res_sel[7]}} & (absd_bytes ? absd_b : absd_h)) |
               ({32{res_sel[8]}} & cls_res) |
               ({32{res_sel[9]}} & unpk_res) |
               ({32{res_sel[10]}} & narrow_res) |
               ({32{res_sel[11]}} & sel_res);
    sat_o = (res_sel[0] & arith_sat) |
            (res_sel[2] & shift_h_sat) |
            (res_sel[3] & shift_b_sat) |
            (res_sel[4] & sllw_ovf) |
            (res_sel[5] & clip_ovf) |
            (res_sel[10] & |narrow_clamp);
  end

`ifdef OD_ASSERT_ON
  // A known operation selects at most one result; known inputs give a known result.
  logic op_known;   // the operation is known
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign op_known = !$isunknown(op_i);
  assign in_known = !$isunknown({op_i, a_i, b_i, imm_i, lmask_i});
  assign out_known = !$isunknown({result_o, sat_o});

  a_res_sel_onehot0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!op_known || $onehot0(res_sel)))
  else $error("od_simd_alu: result select is not one-hot");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_simd_alu: unknown result with known inputs");
`endif

endmodule
