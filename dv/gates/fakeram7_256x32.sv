// fakeram7_256x32: gate-level simulation model of the ASAP7 platform RAM macro of that name
// (256 words of 32 bits, one port, no write mask), for the gate-level test only; written from
// the macro's port list and timing arcs in its LEF and Liberty views.
//
// Behaviour, as the TCM technology wrapper states it: with ce_in high at a rising clk edge,
// we_in high writes wd_in to addr_in and leaves rd_out unknown, we_in low puts the word at
// addr_in on rd_out after the edge; with ce_in low rd_out is unknown after the edge. An unknown
// ce_in or we_in makes the addressed word and rd_out unknown. Latency: one cycle.
//
// Storage: the macro keeps no array of its own. It is a window onto the test bench's byte
// image od_gates_tb.image (the program and data of the three TCMs), placed from the
// instance's hierarchical name: the TCM (u_itcm, u_xdtcm, u_ydtcm), bank gen_bank[b], 32-bit
// lane gen_lane[l] and data row gen_data_row[r] of the od_ram_1p ASAP7 mapping. Word a of the
// macro is the lane's 4 bytes (little-endian) at offset 16 * (256 * r + a) + 8 * b + 4 * l of
// its TCM (two 64-bit banks interleaved on address bit 3).
module fakeram7_256x32 (
  // clock and chip enable
  input  logic        clk,
  input  logic        ce_in,
  // write enable, address, write data
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [31:0] wd_in,
  // read data
  output logic [31:0] rd_out
);

  localparam int unsigned Banks = 2;
  localparam int unsigned MacroWords = 256;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned LaneBytes = 4;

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
    int    lane;
    int    row;
    int    tcm_base;
    path = $sformatf("%m");
    bank = index_after(path, "gen_bank[");
    lane = index_after(path, "gen_lane[");
    row  = index_after(path, "gen_data_row[");
    if (contains(path, "u_itcm")) tcm_base = od_gates_tb.ItcmOffset;
    else if (contains(path, "u_xdtcm")) tcm_base = od_gates_tb.XdtcmOffset;
    else if (contains(path, "u_ydtcm")) tcm_base = od_gates_tb.YdtcmOffset;
    else tcm_base = -1;
    if (bank < 0 || lane < 0 || row < 0 || tcm_base < 0 || bank >= Banks ||
        lane >= WordBytes / LaneBytes) begin
      $fatal(1, "fakeram7_256x32: cannot place %s in a TCM", path);
    end
    stride = Banks * WordBytes;
    origin = tcm_base + stride * MacroWords * row + WordBytes * bank + LaneBytes * lane;
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      for (int i = 0; i < LaneBytes; i++) begin
        od_gates_tb.image[origin+stride*addr_in+i] <= wd_in[8*i+:8];
      end
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      for (int i = 0; i < LaneBytes; i++) begin
        rd_out[8*i+:8] <= od_gates_tb.image[origin+stride*addr_in+i];
      end
    end else if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      // An unknown chip or write enable: the word written and the read data are unknown.
      if (we_in !== 1'b0) begin
        for (int i = 0; i < LaneBytes; i++) od_gates_tb.image[origin+stride*addr_in+i] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
