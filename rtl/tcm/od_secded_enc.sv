// od_secded_enc: encoder of the (39,32) Hsiao SECDED code of od_tcm_ecc_pkg.
//
// check_o[i] is the XOR of the data bits that row i of the parity-check matrix covers (13 or
// 14 bits, an XOR tree of four levels). Combinational, no handshake.
module od_secded_enc
  import od_tcm_ecc_pkg::*;
(
  // data word and its check bits
  input  logic [ ECC_DATA_W-1:0] data_i,
  output logic [ECC_CHECK_W-1:0] check_o
);

  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : gen_check
    localparam logic [ECC_DATA_W-1:0] Row = secded_row(3'(i));
    assign check_o[i] = ^(data_i & Row);
  end

endmodule
