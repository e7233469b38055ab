// od_biu_tb_mem: byte-accurate memory of the bus interface unit test.
//
// An associative array of the bytes written so far; a byte never written reads as the
// address's initial pattern (init_byte). Used twice: as the reference model, updated in the
// order the unit grants the data requests, and as the storage of the random AXI slave.
class od_biu_tb_mem;
  logic [7:0] bytes[logic [31:0]];

  function automatic logic [7:0] read_byte(logic [31:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    return init_byte(addr);
  endfunction

  // The 64-bit beat of the aligned double word holding addr.
  function automatic logic [63:0] read_line(logic [31:0] addr);
    logic [63:0] line;
    for (int unsigned i = 0; i < 8; i++) begin
      line[8*i+:8] = read_byte({addr[31:3], 3'(i)});
    end
    return line;
  endfunction

  // Writes the lanes of be of the aligned double word holding addr.
  function automatic void write_line(logic [31:0] addr, logic [63:0] data, logic [7:0] be);
    for (int unsigned i = 0; i < 8; i++) begin
      if (be[i]) bytes[{addr[31:3], 3'(i)}] = data[8*i+:8];
    end
  endfunction

  function automatic void copy_from(od_biu_tb_mem other);
    bytes = other.bytes;
  endfunction
endclass
