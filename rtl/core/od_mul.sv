// od_mul: two-stage integer multiplier for MUL, MULH, MULHSU and MULHU.
//
// E1: each operand is split into a low and a high halfword; the high halfword is extended
// by one bit with the operand's sign (signed operands: MULH both, MULHSU a only) and the low
// halfword with zero, so four 17x17 signed multipliers form the 16x16 partial products of
// the 64-bit product. The four partial products and the operation are registered at the end
// of E1 when valid_i and en_i are both set (en_i low holds E2).
// E2: the partial products are summed at their weights (2^0, 2^16, 2^16, 2^32) and the low
// word (MUL) or the high word (MULH*) is selected. result_o is combinational from the E2
// registers and valid in the cycle after the operation was in E1.
//
// Timing at 400 MHz: E1 is the operand multiplexer and a 17x17 multiply (about 1.6 ns); E2 is
// a four-operand 64-bit sum (carry-save then one carry-propagate add). Latency 1 cycle
// (E1 to E2); no handshake.
module od_mul
  import od_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  // E1: operation entry
  input  logic        valid_i,
  input  logic        en_i,
  input  od_mul_op_e  op_i,
  input  logic [31:0] a_i,
  input  logic [31:0] b_i,
  // E2: result
  output logic [31:0] result_o
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned ProdW = 2 * (HalfW + 1);  // 17x17 signed product

  // E1: operand halves with the sign extension bit of the high halfword.
  logic        a_signed;
  logic        b_signed;
  logic [16:0] a_lo;
  logic [16:0] a_hi;
  logic [16:0] b_lo;
  logic [16:0] b_hi;

  assign a_signed = (op_i == MUL_MULH) || (op_i == MUL_MULHSU);
  assign b_signed = (op_i == MUL_MULH);
  assign a_lo = {1'b0, a_i[15:0]};
  assign a_hi = {a_signed & a_i[31], a_i[31:16]};
  assign b_lo = {1'b0, b_i[15:0]};
  assign b_hi = {b_signed & b_i[31], b_i[31:16]};

  // The assignment context widens both signed operands to ProdW bits before the multiply.
  logic signed [ProdW-1:0] pp_ll_d;
  logic signed [ProdW-1:0] pp_lh_d;
  logic signed [ProdW-1:0] pp_hl_d;
  logic signed [ProdW-1:0] pp_hh_d;

  assign pp_ll_d = $signed(a_lo) * $signed(b_lo);
  assign pp_lh_d = $signed(a_lo) * $signed(b_hi);
  assign pp_hl_d = $signed(a_hi) * $signed(b_lo);
  assign pp_hh_d = $signed(a_hi) * $signed(b_hi);

  // E1 -> E2 registers (datapath: enable, no reset).
  logic [ProdW-1:0] pp_ll_q;
  logic [ProdW-1:0] pp_lh_q;
  logic [ProdW-1:0] pp_hl_q;
  logic [ProdW-1:0] pp_hh_q;
  logic             high_q;  // MULH, MULHSU, MULHU: select the high word

  always_ff @(posedge clk_i) begin
    if (valid_i && en_i) begin
      pp_ll_q <= pp_ll_d;
      pp_lh_q <= pp_lh_d;
      pp_hl_q <= pp_hl_d;
      pp_hh_q <= pp_hh_d;
      high_q <= (op_i != MUL_MUL);
    end
  end

  // E2: weighted sum of the sign-extended partial products.
  logic [63:0] product;

  assign product = {{(64 - ProdW){pp_ll_q[ProdW-1]}}, pp_ll_q} +
                   {{(48 - ProdW){pp_lh_q[ProdW-1]}}, pp_lh_q, 16'h0000} +
                   {{(48 - ProdW){pp_hl_q[ProdW-1]}}, pp_hl_q, 16'h0000} +
                   {pp_hh_q[31:0], 32'h0000_0000};

  assign result_o = high_q ? product[63:32] : product[31:0];

  // Bits of the high partial product above the 64-bit weight carry no information.
  logic unused_pp_hh;
  logic unused_rst_ni;
  assign unused_pp_hh = ^pp_hh_q[ProdW-1:32];
  assign unused_rst_ni = rst_ni;

`ifdef OD_ASSERT_ON
  a_op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(valid_i && en_i) || !$isunknown(
      {op_i, a_i, b_i}
  )));
`endif

endmodule
