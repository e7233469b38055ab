// fakeram_512x8: gate-level simulation model of the ASAP7 platform RAM macro of that name
// (512 words of 8 bits, one port, no write mask), for the gate-level test only.
//
// Behaviour, as the macro's Liberty view and the TCM technology wrapper state it: with ce_in
// high at a rising clk edge, we_in high writes wd_in to addr_in and leaves rd_out unknown,
// we_in low puts the word at addr_in on rd_out after the edge; with ce_in low rd_out is
// unknown after the edge. Latency: one cycle.
//
// Storage: the macro keeps no array of its own. It is a window onto the test bench's byte
// image od_gates_tb.image (the program and data of the three TCMs), placed from the
// instance's hierarchical name: the TCM (u_itcm, u_xdtcm, u_ydtcm), bank gen_bank[b], tile
// gen_tile[t] and byte lane gen_lane[l] of the od_ram_1p ASAP7 mapping. Word a of the macro is
// the byte at offset 16 * (512 * t + a) + 8 * b + l of its TCM (two 64-bit banks interleaved).
module fakeram_512x8 (
  // clock and chip enable
  input  logic       clk,
  input  logic       ce_in,
  // write enable, address, write data
  input  logic       we_in,
  input  logic [8:0] addr_in,
  input  logic [7:0] wd_in,
  // read data
  output logic [7:0] rd_out
);

  localparam int unsigned Banks = 2;
  localparam int unsigned MacroWords = 512;
  localparam int unsigned WordBytes = 8;

  // Offset of word 0 of this macro in the bench's image, and the distance between words.
  int unsigned origin;
  int unsigned stride;

  // The number in brackets after key in path s, or -1 where key does not occur.
  function automatic int index_after(input string s, input string key);
    int unsigned value;
    for (int i = 0; i + key.len() <= s.len(); i++) begin
      if (s.substr(i, i + key.len() - 1) == key) begin
        value = 0;
        for (int j = i + key.len(); j < s.len() && s[j] >= "0" && s[j] <= "9"; j++) begin
          value = value * 10 + (s[j] - "0");
        end
        return value;
      end
    end
    return -1;
  endfunction

  function automatic bit contains(input string s, input string key);
    for (int i = 0; i + key.len() <= s.len(); i++) begin
      if (s.substr(i, i + key.len() - 1) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    string path;
    int    bank;
    int    tile;
    int    lane;
    int    tcm_base;
    path = $sformatf("%m");
    bank = index_after(path, "gen_bank[");
    tile = index_after(path, "gen_tile[");
    lane = index_after(path, "gen_lane[");
    if (contains(path, "u_itcm")) tcm_base = od_gates_tb.ItcmOffset;
    else if (contains(path, "u_xdtcm")) tcm_base = od_gates_tb.XdtcmOffset;
    else if (contains(path, "u_ydtcm")) tcm_base = od_gates_tb.YdtcmOffset;
    else tcm_base = -1;
    if (bank < 0 || tile < 0 || lane < 0 || tcm_base < 0 || bank >= Banks || lane >= WordBytes)
    begin
      $fatal(1, "fakeram_512x8: cannot place %s in a TCM", path);
    end
    stride = Banks * WordBytes;
    origin = tcm_base + stride * MacroWords * tile + WordBytes * bank + lane;
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      od_gates_tb.image[origin+stride*addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= od_gates_tb.image[origin+stride*addr_in];
    end else if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      // An unknown chip or write enable: the word written and the read data are unknown.
      if (we_in !== 1'b0) od_gates_tb.image[origin+stride*addr_in] <= 'x;
      rd_out <= 'x;
    end
  end

endmodule
