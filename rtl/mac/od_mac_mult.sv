// od_mac_mult: E1 products of the MAC unit.
//
// - 16x16 mode (MAC2/MSU2/MUL2, .H and .HQ): prod_o[h] = a.h * b.h for the two signed
//   halfwords, shifted left by one in fractional mode (Q15 x Q15 to Q31, "Scalable DSP Core
//   Architecture Addressing Compiler Requirements", section 2.4, Figure 6).
// - dot mode (DOT4.B, DOT4.BSU): prod_o[0] = the sum of the four byte products a.b(i) * b.b(i),
//   the bytes of b signed and those of a signed or unsigned; prod_o[1] = 0.
// The products are exact: -1.0 x -1.0 in fractional mode gives +2^31, which the guard bits of
// the accumulator hold (no saturation of a single product). The two outputs are summed with
// the accumulator in E2.
// The byte products have their own 9x9 arrays instead of sharing the partial products of the
// 16x16 arrays: sharing needs a second carry-propagate adder after the byte arrays to form the
// 16x16 product, which lengthens the E1 path by about 0.7 ns for no saving in area.
//
// Combinational (E1: operand forwarding plus a 16x16 multiply, within 2.5 ns); no handshake.
module od_mac_mult
  import od_pkg::*;
#(
  parameter int unsigned ProdW = 33  // 16x16 product with the fractional shift
) (
  // mode
  input  logic             dot_i,         // sum of four byte products instead of 16x16 products
  input  logic             a_unsigned_i,  // dot mode: bytes of a unsigned (DOT4.BSU)
  input  logic             frac_i,        // 16x16 mode: fractional left shift by one
  // operands rs1 and rs2
  input  logic [31:0]      a_i,
  input  logic [31:0]      b_i,
  // products, two's complement
  output logic [ProdW-1:0] prod_o [2]
);

  localparam int unsigned NUM_HALVES = 2;
  localparam int unsigned NUM_BYTES = 4;
  localparam int unsigned BYTE_PROD_W = 18;  // 9x9 signed product
  localparam int unsigned DOT_W = 20;  // sum of four byte products

  if (ProdW != 33) begin : gen_prod_w_check
    $fatal(1, "od_mac_mult: ProdW must be 33 (16x16 product shifted left by one)");
  end

  // 16x16 signed products.
  logic signed [31:0] half_prod[NUM_HALVES];

  for (genvar h = 0; h < NUM_HALVES; h++) begin : gen_half
    assign half_prod[h] = $signed(a_i[16*h+:16]) * $signed(b_i[16*h+:16]);
  end

  // Byte products: each byte extended by one bit, the sign or zero for the unsigned bytes.
  logic signed [BYTE_PROD_W-1:0] byte_prod [NUM_BYTES];
  logic signed [      DOT_W-1:0] dot_sum;

  for (genvar k = 0; k < NUM_BYTES; k++) begin : gen_byte
    logic signed [8:0] a_x;
    logic signed [8:0] b_x;
    assign a_x = {a_i[8*k+7] & !a_unsigned_i, a_i[8*k+:8]};
    assign b_x = {b_i[8*k+7], b_i[8*k+:8]};
    assign byte_prod[k] = a_x * b_x;
  end

  assign dot_sum = DOT_W'(byte_prod[0]) + DOT_W'(byte_prod[1]) + DOT_W'(byte_prod[2]) +
                   DOT_W'(byte_prod[3]);

  always_comb begin
    if (dot_i) begin
      prod_o[0] = ProdW'(dot_sum);
      prod_o[1] = '0;
    end else if (frac_i) begin
      prod_o[0] = {half_prod[0], 1'b0};
      prod_o[1] = {half_prod[1], 1'b0};
    end else begin
      prod_o[0] = ProdW'(half_prod[0]);
      prod_o[1] = ProdW'(half_prod[1]);
    end
  end

`ifdef OD_ASSERT_ON
  // Combinational unit: immediate checks whenever an input changes.
  always_comb begin
    if (!$isunknown({dot_i, a_unsigned_i, frac_i, a_i, b_i})) begin
      assert (!$isunknown({prod_o[0], prod_o[1]}))
      else $error("od_mac_mult: unknown product with known inputs");
    end
  end
`endif

endmodule
