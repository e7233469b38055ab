// od_tcm_tb_secded: independent model of the TCM's (39,32) Hsiao SECDED code, written from
// the parity-check matrix of the TCM page (section "ECC", table of data-bit columns). It
// computes bit by bit: check bit i is the parity of the data bits whose column has bit i
// set; decoding looks the syndrome up among the 39 columns (data columns of the table, unit
// columns of the check bits). It shares nothing with the RTL's encoder or decoder.
class od_tcm_tb_secded;
  // Column of data bit j, as printed in the specification (hexadecimal, bit i = check bit i).
  // verilog_format: off
  static const bit [6:0] Col[32] = '{
      7'h0b, 7'h0d, 7'h0e, 7'h13, 7'h15, 7'h16, 7'h1a, 7'h1c,
      7'h23, 7'h25, 7'h26, 7'h29, 7'h2a, 7'h2c, 7'h31, 7'h32,
      7'h34, 7'h38, 7'h43, 7'h45, 7'h46, 7'h49, 7'h4a, 7'h4c,
      7'h51, 7'h52, 7'h54, 7'h58, 7'h61, 7'h64, 7'h68, 7'h70
  };
  // verilog_format: on

  static function bit [6:0] encode(bit [31:0] data);
    bit [6:0] check = '0;
    for (int i = 0; i < 7; i++) begin
      for (int j = 0; j < 32; j++) begin
        if (Col[j][i]) check[i] ^= data[j];
      end
    end
    return check;
  endfunction

  // Syndrome of a stored lane: stored check bits XOR the check bits of the stored data.
  static function bit [6:0] syndrome(bit [31:0] data, bit [6:0] check);
    return check ^ encode(data);
  endfunction

  // Column of code-word bit k (0 to 31 data, 32 to 38 check bit k - 32).
  static function bit [6:0] column(int k);
    return (k < 32) ? Col[k] : 7'(1 << (k - 32));
  endfunction

  // 0: no error, 1: single (bit position in pos), 2: uncorrectable.
  static function int classify(bit [6:0] syn, output int pos);
    pos = -1;
    if (syn == '0) return 0;
    for (int k = 0; k < 39; k++) begin
      if (column(k) == syn) begin
        pos = k;
        return 1;
      end
    end
    return 2;
  endfunction

  // Self-check of the table: 39 distinct nonzero columns of odd weight, rows of 13 or 14.
  static function bit table_ok();
    for (int a = 0; a < 39; a++) begin
      if ($countones(column(a)) % 2 != 1) return 0;
      for (int b = a + 1; b < 39; b++) begin
        if (column(a) == column(b)) return 0;
      end
    end
    for (int i = 0; i < 7; i++) begin
      int w = 0;
      for (int j = 0; j < 32; j++) w += Col[j][i];
      if (w < 13 || w > 14) return 0;
    end
    return 1;
  endfunction
endclass
