// od_axi_slave_tb_model: byte-accurate memory behind the AXI slave, written from the AMBA AXI
// protocol specification (section "Burst address": Start_Address, Number_Bytes,
// Aligned_Address, Wrap_Boundary, Address_N, Lower_Byte_Lane and Upper_Byte_Lane).
//
// The memory map is the product's: the ITCM, X DTCM and Y DTCM; any other byte is outside and
// answers SLVERR; a burst the protocol forbids answers SLVERR on every beat and writes
// nothing. A beat's bytes are written where its strobe is set within its byte lanes. A
// read returns the whole 64-bit word that holds the beat address (the slave's documented
// behaviour for narrow reads); a beat outside the memories returns zero data.
class od_axi_slave_tb_model;
  localparam int unsigned DataBusBytes = 8;
  localparam int unsigned NumRegions = 3;

  byte unsigned mem    [int unsigned];
  int unsigned  base   [NumRegions];
  int unsigned  bytes  [NumRegions];

  function new(int unsigned itcm_base, int unsigned itcm_bytes, int unsigned xdtcm_base,
               int unsigned xdtcm_bytes, int unsigned ydtcm_base, int unsigned ydtcm_bytes);
    base[0]  = itcm_base;
    bytes[0] = itcm_bytes;
    base[1]  = xdtcm_base;
    bytes[1] = xdtcm_bytes;
    base[2]  = ydtcm_base;
    bytes[2] = ydtcm_bytes;
  endfunction

  function bit in_memory(int unsigned a);
    for (int r = 0; r < NumRegions; r++) begin
      if ((a >= base[r]) && (a - base[r] < bytes[r])) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Address_N of beat n (n = 0 for the first transfer).
  static function int unsigned beat_addr(od_axi_slave_tb_txn t, int unsigned n);
    longint unsigned start, number_bytes, aligned, burst_length, wrap_boundary, wrap_size;
    longint unsigned a;
    start = 64'(t.addr);
    number_bytes = 64'd1 << t.size;
    burst_length = 64'(t.len) + 1;
    aligned = (start / number_bytes) * number_bytes;
    if (t.burst == 0 || n == 0) return t.addr;  // FIXED, or the first transfer
    a = aligned + n * number_bytes;
    if (t.burst == 2) begin  // WRAP
      wrap_size = number_bytes * burst_length;
      wrap_boundary = (start / wrap_size) * wrap_size;
      while (a >= wrap_boundary + wrap_size) a -= wrap_size;
    end
    return int'(a);
  endfunction

  // A burst the protocol forbids, which the slave refuses (every beat SLVERR, nothing
  // written): a transfer size wider than the data bus (section "Burst size"), the reserved
  // burst type, a WRAP burst whose length is not 2, 4, 8 or 16 or whose start address is not
  // aligned to the transfer size, a FIXED burst of more than 16 beats (sections "Burst
  // length" and "Burst type"), and an INCR burst whose last transfer starts in another 4 KB
  // page than its first.
  static function bit refused(od_axi_slave_tb_txn t);
    if ((1 << t.size) > DataBusBytes) return 1'b1;
    if (t.burst == 3) return 1'b1;
    if (t.burst == 2) begin
      if (t.addr % (1 << t.size) != 0) return 1'b1;
      return !((t.len == 1) || (t.len == 3) || (t.len == 7) || (t.len == 15));
    end
    if (t.burst == 0) return (t.len > 15);
    return (beat_addr(t, t.len) / 4096) != (t.addr / 4096);
  endfunction

  // Lower_Byte_Lane and Upper_Byte_Lane of beat n.
  static function void beat_lanes(od_axi_slave_tb_txn t, int unsigned n, output int unsigned lo,
                                  output int unsigned hi);
    int unsigned number_bytes, a, aligned;
    number_bytes = 1 << t.size;
    if (t.burst == 0 || n == 0) begin
      a = t.addr;
      aligned = (a / number_bytes) * number_bytes;
      lo = a - (a / DataBusBytes) * DataBusBytes;
      hi = aligned + (number_bytes - 1) - (a / DataBusBytes) * DataBusBytes;
    end else begin
      a = beat_addr(t, n);
      lo = a - (a / DataBusBytes) * DataBusBytes;
      hi = lo + number_bytes - 1;
    end
  endfunction

  // Bytes the transaction may touch, widened to whole 64-bit words.
  static function void txn_range(od_axi_slave_tb_txn t, output int unsigned lo,
                                 output int unsigned hi);
    int unsigned a;
    lo = 32'hffff_ffff;
    hi = 0;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      a = beat_addr(t, n) & ~(DataBusBytes - 1);
      if (a < lo) lo = a;
      if (a + DataBusBytes - 1 > hi) hi = a + DataBusBytes - 1;
    end
  endfunction

  function logic [63:0] read_word(int unsigned a);
    logic [63:0] w;
    int unsigned word_addr;
    word_addr = a & ~(DataBusBytes - 1);
    for (int unsigned i = 0; i < DataBusBytes; i++) begin
      w[8*i+:8] = mem.exists(word_addr + i) ? mem[word_addr+i] : 8'h00;
    end
    return w;
  endfunction

  function void write_byte(int unsigned a, byte unsigned value);
    mem[a] = value;
  endfunction

  function byte unsigned read_byte(int unsigned a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  // Applies the write beat n of t: strobed bytes within the beat's lanes, inside the memories.
  function void write_beat(od_axi_slave_tb_txn t, int unsigned n);
    int unsigned a, lo, hi, word_addr;
    a = beat_addr(t, n);
    beat_lanes(t, n, lo, hi);
    word_addr = a & ~(DataBusBytes - 1);
    if (!in_memory(a) || refused(t)) return;
    for (int unsigned i = lo; i <= hi; i++) begin
      if (t.wstrb[n][i]) mem[word_addr+i] = t.wdata[n][8*i+:8];
    end
  endfunction
endclass
