// od_secded_dec: decoder of the (39,32) Hsiao SECDED code of od_tcm_ecc_pkg.
//
// The syndrome is the stored check bits XOR the check bits recomputed from the stored data.
// Zero: no error. Odd weight: a single-bit error; the data bit whose column equals the
// syndrome is inverted in data_o (a syndrome of weight 1 is a check bit: data unchanged), and
// a syndrome of weight 3 or more that matches no column (three of the 35 weight-3 columns and
// the weights 5 and 7 are unused) is reported as double. Even nonzero weight: a double-bit
// error, data_o is the stored data. Combinational: syndrome (XOR tree), then the column
// compares and the correction in parallel with the weight parity. No handshake.
module od_secded_dec
  import od_tcm_ecc_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // stored code word
  input  logic [ ECC_DATA_W-1:0] data_i,
  input  logic [ECC_CHECK_W-1:0] check_i,
  // corrected data and the result
  output logic [ ECC_DATA_W-1:0] data_o,
  output logic [ECC_CHECK_W-1:0] syndrome_o,
  output logic                   single_o,
  output logic                   double_o
);

  logic [ECC_CHECK_W-1:0] recomputed;
  logic [ ECC_DATA_W-1:0] flip;
  logic                   is_check;

  od_secded_enc u_enc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .data_i (data_i),
    .check_o(recomputed)
  );

  assign syndrome_o = check_i ^ recomputed;
  // a syndrome of weight 1: the column of a check bit
  always_comb begin
    is_check = 1'b0;
    for (int unsigned i = 0; i < ECC_CHECK_W; i++) begin
      is_check = is_check || (syndrome_o == ECC_CHECK_W'(1 << i));
    end
  end

  for (genvar j = 0; j < ECC_DATA_W; j++) begin : gen_flip
    assign flip[j] = (syndrome_o == SECDED_COL[j]);
  end

  assign data_o = data_i ^ flip;
  // A single-bit error is a syndrome equal to a column: a check bit or a data bit.
  assign single_o = is_check || (flip != '0);
  assign double_o = (syndrome_o != '0) && !single_o;

`ifdef OD_ASSERT_ON
  // At most one data bit is corrected, never together with a check-bit syndrome, and a
  // correction implies a syndrome of odd weight.
  a_one_flip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (((flip & (flip - 1'b1)) == '0) && !(is_check && (flip != '0))));
  a_flip_odd :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((flip == '0) || ^syndrome_o));
`endif

endmodule
