// od_secded_enc: encoder of the (39,32) Hsiao SECDED code of od_tcm_ecc_pkg.
//
// check_o[i] is the XOR of the data bits that row i of the parity-check matrix covers (13 or
// 14 bits, an XOR tree of four levels). Combinational, no handshake.
module od_secded_enc
  import od_tcm_ecc_pkg::*;
(
  // clock and reset, used only by the assertions (no state)
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // data word and its check bits
  input  logic [ ECC_DATA_W-1:0] data_i,
  output logic [ECC_CHECK_W-1:0] check_o
);

  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : gen_check
    localparam logic [ECC_DATA_W-1:0] Row = secded_row(3'(i));
    assign check_o[i] = ^(data_i & Row);
  end

  // The table is a Hsiao code: every data column has odd weight of at least 3 and no two are
  // equal, so every single-bit error has its own odd syndrome and a double one an even,
  // non-zero one. Checked at elaboration.
  function automatic logic hsiao_ok();
    logic ok;
    ok = 1'b1;
    for (int unsigned j = 0; j < ECC_DATA_W; j++) begin
      ok &= ($countones(SECDED_COL[j]) >= 3) && (($countones(SECDED_COL[j]) & 1) == 1);
      for (int unsigned k = j + 1; k < ECC_DATA_W; k++) begin
        ok &= (SECDED_COL[j] != SECDED_COL[k]);
      end
    end
    return ok;
  endfunction

  if (!hsiao_ok()) begin : gen_table_check
    $fatal(1, "od_secded_enc: SECDED_COL is not a Hsiao code");
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // Every column has odd weight, so the check bits' parity equals the data word's parity: an
  // encoder row that drops or adds a data bit breaks it whenever that bit is set.
  a_check_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((^check_o) == (^data_i)));
`endif

endmodule
