// od_mac_mult: E1 products of the MAC unit, delivered as four 40-bit rows and a carry-in that
// E2 adds to the accumulator in one carry-save sum and one adder.
//
// Four 17x17 signed arrays (a half extended by its sign or by zero): M0 = a.h0 x b0 and
// M1 = a.h1 x b1, with b0/b1 the halves of b, one half of b for both (Q31 x Q15) or sign-
// extended bytes of b (DOT2.HBL/HBH); the cross arrays M2 = a.h1 x zext(b.h0) and
// M3 = zext(a.h0) x b.h1 serve Q31 x Q31 and MULHR. Rows by mode:
// - MODE_H: M0, M1, shifted left by one when frac_i ("Scalable DSP Core Architecture
//   Addressing Compiler Requirements", section 2.4, Figure 6); DOT2: M0, M1.
// - MODE_DOT: the sum of four byte products (9x9 arrays; a and b bytes signed or unsigned).
// - MODE_SAD: the four absolute byte differences |a.bi - b.bi| (unsigned bytes).
// - MODE_WH: Q31 x Q15: 2*M1, M0 >>> 15 and the rounding carry of M0[15:0] (rnd_i).
// - MODE_WW: Q31 x Q31: 2*M1, M2 >>> 15, M3 >>> 15, M0 >> 31.
// - MODE_MULH: M1, M2, M3, M0 unshifted; E2 aligns them in its own sum.
// - MODE_ETSI: one lane, 2*M0 or 2*M1, replaced by 2^31 - 1 when both halves are 0x8000
//   (ETSI L_mult; psat_o). Other modes: zero.
// Products are exact; (-1) x (-1) fractional gives +2^31, held by the guard bits.
// Each path is one multiplier array or one byte subtractor: no carry chain follows another.
// Combinational (E1: operand forwarding plus a 17x17 multiply, within 2.5 ns); no handshake.
module od_mac_mult
  import od_pkg::*;
#(
  parameter int unsigned RowW = 40  // row width, that of the accumulator
) (
  // clock and reset, used only by the assertions (no state)
  input  logic            clk_i,
  input  logic            rst_ni,
  // mode and operand forms
  input  logic [2:0]      mode_i,        // od_mac MODE_* code
  input  logic            frac_i,        // MODE_H: fractional left shift by one
  input  logic [1:0]      bsel_i,        // b operand of M0/M1: 0 halves, 1 bytes 0/1,
                                         // 2 bytes 2/3, 3 one half (half_i)
  input  logic            half_i,        // bsel_i = 3: rs2.h1 instead of rs2.h0
  input  logic            a_unsigned_i,  // MODE_DOT: bytes of a unsigned
  input  logic            b_unsigned_i,  // MODE_DOT: bytes of b unsigned
  input  logic [1:0]      rnd_i,         // MODE_WH: 00 truncate, 01 two's compl., 10 convergent
  input  logic            lane_i,        // MODE_ETSI: lane h1 instead of h0
  // operands rs1 and rs2
  input  logic [31:0]     a_i,
  input  logic [31:0]     b_i,
  // rows and carry-in of the E2 sum, two's complement
  output logic [RowW-1:0] row_o [4],
  output logic            cin_o,
  output logic            psat_o         // MODE_ETSI: the product was clamped
);

  localparam int unsigned NUM_ROWS = 4;
  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned ARR_W = 17;  // array operand: a half with one extension bit
  localparam int unsigned MUL_W = 34;
  localparam int unsigned BYTE_PROD_W = 18;  // 9x9 signed product
  localparam int unsigned DOT_W = 20;  // sum of four byte products
  localparam logic [2:0] MODE_H = 3'd0;
  localparam logic [2:0] MODE_DOT = 3'd1;
  localparam logic [2:0] MODE_SAD = 3'd2;
  localparam logic [2:0] MODE_WH = 3'd3;
  localparam logic [2:0] MODE_WW = 3'd4;
  localparam logic [2:0] MODE_MULH = 3'd5;
  localparam logic [2:0] MODE_ETSI = 3'd6;
  localparam logic [1:0] BSEL_HALVES = 2'd0;
  localparam logic [1:0] BSEL_BYTES_LO = 2'd1;
  localparam logic [1:0] BSEL_BYTES_HI = 2'd2;
  localparam logic [1:0] RND_TWOS = 2'b01;
  localparam logic [1:0] RND_CONV = 2'b10;

  if (RowW != 40) begin : gen_row_w_check
    $fatal(1, "od_mac_mult: RowW must be 40 (the accumulator width)");
  end

  // ------------------------------------------------------------------------------------------
  // Array operands
  // ------------------------------------------------------------------------------------------
  logic              a0_unsigned;   // a.h0 is the low half of a Q31 value
  logic              b0_unsigned;   // b.h0 is the low half of a Q31 value (WW, MULH)
  logic [ARR_W-1:0]  x0;
  logic [ARR_W-1:0]  x1;
  logic [ARR_W-1:0]  y0;
  logic [ARR_W-1:0]  y1;
  logic [15:0]       b_half;

  assign a0_unsigned = (mode_i == MODE_WH) || (mode_i == MODE_WW) || (mode_i == MODE_MULH);
  assign b0_unsigned = (mode_i == MODE_WW) || (mode_i == MODE_MULH);
  assign b_half = half_i ? b_i[31:16] : b_i[15:0];
  assign x0 = {a_i[15] & !a0_unsigned, a_i[15:0]};
  assign x1 = {a_i[31], a_i[31:16]};

  always_comb begin
    unique case (bsel_i)
      BSEL_HALVES: begin
        y0 = {b_i[15] & !b0_unsigned, b_i[15:0]};
        y1 = {b_i[31], b_i[31:16]};
      end
      BSEL_BYTES_LO: begin
        y0 = ARR_W'($signed(b_i[7:0]));
        y1 = ARR_W'($signed(b_i[15:8]));
      end
      BSEL_BYTES_HI: begin
        y0 = ARR_W'($signed(b_i[23:16]));
        y1 = ARR_W'($signed(b_i[31:24]));
      end
      default: begin  // one half of b for both arrays (Q31 x Q15)
        y0 = {b_half[15], b_half};
        y1 = {b_half[15], b_half};
      end
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Arrays
  // ------------------------------------------------------------------------------------------
  logic signed [MUL_W-1:0] m0;
  logic signed [MUL_W-1:0] m1;
  logic signed [MUL_W-1:0] m2;
  logic signed [MUL_W-1:0] m3;

  assign m0 = $signed(x0) * $signed(y0);
  assign m1 = $signed(x1) * $signed(y1);
  assign m2 = $signed(x1) * $signed({1'b0, b_i[15:0]});
  assign m3 = $signed({1'b0, a_i[15:0]}) * $signed({b_i[31], b_i[31:16]});

  // Byte products: each byte extended by one bit, its sign or zero.
  logic signed [BYTE_PROD_W-1:0] byte_prod [NUM_BYTES];
  logic signed [      DOT_W-1:0] dot_sum;
  logic        [            8:0] byte_absd [NUM_BYTES];

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_byte
    logic signed [8:0] a_x;
    logic signed [8:0] b_x;
    logic signed [8:0] diff;  // zext(a.bk) - zext(b.bk)
    logic signed [8:0] rdiff;  // zext(b.bk) - zext(a.bk)
    assign a_x = {a_i[8*k+7] & !a_unsigned_i, a_i[8*k+:8]};
    assign b_x = {b_i[8*k+7] & !b_unsigned_i, b_i[8*k+:8]};
    assign byte_prod[k] = a_x * b_x;
    // Both differences in parallel, the non-negative one selected: no negation after a
    // subtraction.
    assign diff = $signed({1'b0, a_i[8*k+:8]}) - $signed({1'b0, b_i[8*k+:8]});
    assign rdiff = $signed({1'b0, b_i[8*k+:8]}) - $signed({1'b0, a_i[8*k+:8]});
    assign byte_absd[k] = diff[8] ? rdiff : diff;
  end

  assign dot_sum = DOT_W'(byte_prod[0]) + DOT_W'(byte_prod[1]) + DOT_W'(byte_prod[2]) +
                   DOT_W'(byte_prod[3]);

  // ------------------------------------------------------------------------------------------
  // Rounding carry of Q31 x Q15: x = M1 * 2^16 + M0, discarded bits M0[14:0], result bit 0 is
  // M0[15] (2 * M1 is even)
  // ------------------------------------------------------------------------------------------
  logic wh_half;
  logic wh_sticky;
  logic wh_inc;

  assign wh_half = m0[14];
  assign wh_sticky = |m0[13:0];
  always_comb begin
    unique case (rnd_i)
      RND_TWOS: wh_inc = wh_half;
      RND_CONV: wh_inc = wh_half & (wh_sticky | m0[15]);
      default:  wh_inc = 1'b0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // ETSI L_mult: the clamp is decided from the operands beside the array, not from its output
  // ------------------------------------------------------------------------------------------
  logic        etsi_clamp;
  logic [15:0] etsi_a;
  logic [15:0] etsi_b;

  assign etsi_a = lane_i ? a_i[31:16] : a_i[15:0];
  assign etsi_b = lane_i ? b_i[31:16] : b_i[15:0];
  assign etsi_clamp = (etsi_a == 16'h8000) && (etsi_b == 16'h8000);
  assign psat_o = (mode_i == MODE_ETSI) && etsi_clamp;

  // ------------------------------------------------------------------------------------------
  // Rows
  // ------------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned r = 0; r < NUM_ROWS; r++) begin
      row_o[r] = '0;
    end
    cin_o = 1'b0;
    unique case (mode_i)
      MODE_H: begin
        row_o[0] = frac_i ? RowW'($signed({m0, 1'b0})) : RowW'(m0);
        row_o[1] = frac_i ? RowW'($signed({m1, 1'b0})) : RowW'(m1);
      end
      MODE_DOT: row_o[0] = RowW'(dot_sum);
      MODE_SAD: begin
        for (int unsigned r = 0; r < NUM_ROWS; r++) begin
          row_o[r] = RowW'(byte_absd[r]);
        end
      end
      MODE_WH: begin
        row_o[0] = RowW'($signed({m1, 1'b0}));
        row_o[1] = RowW'(m0 >>> 15);
        cin_o = wh_inc;
      end
      MODE_WW: begin
        row_o[0] = RowW'($signed({m1, 1'b0}));
        row_o[1] = RowW'(m2 >>> 15);
        row_o[2] = RowW'(m3 >>> 15);
        row_o[3] = RowW'(m0 >>> 31);
      end
      MODE_MULH: begin
        row_o[0] = RowW'(m1);
        row_o[1] = RowW'(m2);
        row_o[2] = RowW'(m3);
        row_o[3] = RowW'(m0);
      end
      MODE_ETSI: begin
        if (etsi_clamp) begin
          row_o[0] = RowW'(32'h7FFF_FFFF);
        end else begin
          row_o[0] = lane_i ? RowW'($signed({m1, 1'b0})) : RowW'($signed({m0, 1'b0}));
        end
      end
      default: ;
    endcase
  end

`ifdef OD_ASSERT_ON
  // Known inputs give known rows.
  logic in_known;   // every input is known
  logic out_known;  // every output is known

  assign in_known = !$isunknown({mode_i, frac_i, bsel_i, half_i, a_unsigned_i, b_unsigned_i, rnd_i,
                                 lane_i, a_i, b_i});
  assign out_known = !$isunknown({row_o[0], row_o[1], row_o[2], row_o[3], cin_o, psat_o});

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!in_known || out_known))
  else $error("od_mac_mult: unknown row with known inputs");
`endif

endmodule
