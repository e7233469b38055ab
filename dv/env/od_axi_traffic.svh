// od_axi_traffic: continuous self-checking DMA traffic through od_top's AXI4 slave port into a
// region of a TCM that the program does not use, while the program runs.
//
// The region (base, bytes) is split in two halves. prepare writes a known pattern into the read
// half (before the core starts). run starts NumWriters write processes and NumReaders read
// processes, one AXI ID each, that issue Beats-beat bursts back to back until stop is set: a writer
// writes a fresh pattern into its slot of the write half and reads every fourth burst back; a
// reader reads the read half slot by slot; every read beat is compared with the expected word.
// Burst INCR, or FIXED to aim every beat at one bank (the slot address then selects the bank:
// address bit 3). With a second region (add_region, same size; for example one in each DTCM)
// writer and reader k use region k modulo the number of regions, so both are always busy.
// errors counts mismatches and non-OKAY responses. A burst aborted by a reset (the agent's
// reset count changed during the call) is not checked and counts in aborted; a writer whose
// write was aborted writes the slot again before it reads it back. bursts_after_reset counts
// the bursts completed after the last reset.
// +axi_traffic_narrow (INCR traffic): narrow_pass checks narrow transfers of 1, 2 and 4 bytes
// and WRAP bursts of 64-bit and 32-bit beats on one slot: once in prepare (before the core
// starts), then by writer 0 after each of its slot writes. Expected data come from a byte image
// of the slot that the pass updates by the AXI address rules (AMBA AXI protocol
// specification, "Burst address": narrow beats on the lanes of their address, WRAP addresses
// wrapping at the burst's aligned block); narrow_passes counts the passes done.
class od_axi_traffic;
  localparam int unsigned NumWriters = 2;
  localparam int unsigned NumReaders = 2;

  od_axi_master_agent agent;
  logic [31:0] regions[$];
  logic [31:0] base;
  int unsigned bytes;
  int unsigned beats;
  logic [1:0]  burst;
  int unsigned bank;
  bit          stop;
  int unsigned errors;
  int unsigned write_bursts;
  int unsigned read_bursts;
  int unsigned aborted;
  int unsigned bursts_after_reset;
  bit          narrow;
  int unsigned narrow_passes;

  function new(od_axi_master_agent agent, logic [31:0] base, int unsigned bytes, int unsigned beats,
               logic [1:0] burst, int unsigned bank);
    this.agent = agent;
    this.base = base;
    this.bytes = bytes;
    this.beats = beats;
    this.burst = burst;
    this.bank = bank;
    stop = 1'b0;
    errors = 0;
    write_bursts = 0;
    read_bursts = 0;
    aborted = 0;
    bursts_after_reset = 0;
    // the pass needs a slot of at least 64 bytes (its 64-byte WRAP block)
    narrow = $test$plusargs("axi_traffic_narrow") && (burst == `OD_AXI_BURST_INCR) &&
             (beats >= 8);
    narrow_passes = 0;
    regions.push_back(base);
  endfunction

  // A further region of the same size.
  function void add_region(logic [31:0] region_base);
    regions.push_back(region_base);
  endfunction

  function void count_done();
    if (agent.resets == 0) return;
    bursts_after_reset++;
  endfunction

  function int unsigned slot_bytes();
    return (burst == `OD_AXI_BURST_FIXED) ? 16 : 8 * beats;
  endfunction

  // Slots of one half; at least one.
  function int unsigned slots();
    int unsigned n;
    n = (bytes / 2) / slot_bytes();
    return (n == 0) ? 1 : n;
  endfunction

  function logic [31:0] slot_addr(int unsigned region, bit write_half, int unsigned slot);
    return regions[region] + (write_half ? bytes / 2 : 0) + slot * slot_bytes() +
           ((burst == `OD_AXI_BURST_FIXED) ? 8 * bank : 0);
  endfunction

  // Beat i of a burst at addr: its address for INCR, the one address for FIXED.
  function logic [31:0] beat_addr(logic [31:0] addr, int unsigned i);
    return (burst == `OD_AXI_BURST_FIXED) ? addr : addr + 8 * i;
  endfunction

  static function logic [63:0] pattern(logic [31:0] addr, int unsigned gen);
    return {addr ^ 32'h5a5a_0000, gen ^ 32'hc3c3_3c3c};
  endfunction

  // Expected read of beat i: FIXED returns the last beat written at the address.
  function logic [63:0] expect_beat(logic [31:0] addr, int unsigned i, int unsigned gen);
    if (burst == `OD_AXI_BURST_FIXED) return pattern(addr, gen + beats - 1);
    return pattern(beat_addr(addr, i), gen);
  endfunction

  // ok is 0 when a reset aborted the burst.
  task automatic write_slot(int unsigned id, logic [31:0] addr, int unsigned gen, output bit ok);
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [1:0]  resp;
    int unsigned resets;
    for (int unsigned i = 0; i < beats; i++) begin
      if (burst == `OD_AXI_BURST_FIXED) data.push_back(pattern(addr, gen + i));
      else data.push_back(pattern(beat_addr(addr, i), gen));
      strb.push_back(8'hff);
    end
    resets = agent.resets;
    agent.write_burst(id[od_pkg::AXI_SLV_ID_W-1:0], addr, 3'd3, burst, data, strb, resp);
    ok = (agent.resets == resets);
    if (!ok) begin
      aborted++;
      return;
    end
    write_bursts++;
    count_done();
    if (resp != `OD_AXI_RESP_OKAY) begin
      $display("[axi-traffic] ERROR: write at %08x: response %0d", addr, resp);
      errors++;
    end
  endtask

  task automatic read_slot(int unsigned id, logic [31:0] addr, int unsigned gen);
    logic [63:0] data[$];
    logic [1:0]  resp;
    int unsigned resets;
    resets = agent.resets;
    agent.read_burst(id[od_pkg::AXI_SLV_ID_W-1:0], addr, 8'(beats - 1), 3'd3, burst, data, resp);
    if (agent.resets != resets) begin
      aborted++;
      return;
    end
    read_bursts++;
    count_done();
    if (resp != `OD_AXI_RESP_OKAY) begin
      $display("[axi-traffic] ERROR: read at %08x: response %0d", addr, resp);
      errors++;
    end
    for (int unsigned i = 0; i < beats; i++) begin
      if (data[i] !== expect_beat(addr, i, gen)) begin
        if (errors < 10) begin
          $display("[axi-traffic] ERROR: read at %08x beat %0d: %016x, expected %016x (%0t)", addr,
                   i, data[i], expect_beat(addr, i, gen), $time);
        end
        errors++;
      end
    end
  endtask

  // Address of beat i of a burst (start, 2^size bytes a beat, len + 1 beats): INCR from the
  // start aligned to the beat size, WRAP inside the block of (len + 1) beats that holds it.
  static function logic [31:0] burst_beat_addr(logic [31:0] start, logic [2:0] size,
                                               logic [1:0] kind, int unsigned len, int unsigned i);
    logic [31:0] nbytes;
    logic [31:0] block;
    logic [31:0] lo;
    nbytes = 32'd1 << size;
    if (kind == `OD_AXI_BURST_WRAP) begin
      block = nbytes * (len + 1);
      lo = start - (start % block);
      return lo + ((start - lo + nbytes * i) % block);
    end
    return (i == 0) ? start : (start & ~(nbytes - 1)) + nbytes * i;
  endfunction

  // One write burst checked by its response, the slot image updated. Returns 0 on a reset.
  task automatic narrow_write(int unsigned id, logic [31:0] slot, logic [31:0] start,
                              logic [2:0] size, logic [1:0] kind, int unsigned len,
                              int unsigned seed, ref logic [7:0] img[], output bit ok);
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [1:0]  resp;
    int unsigned resets;
    for (int unsigned i = 0; i <= len; i++) begin
      logic [31:0] a;
      logic [63:0] d;
      logic [7:0]  st;
      a = burst_beat_addr(start, size, kind, len, i);
      d = pattern(a, seed + i);
      st = '0;
      for (int unsigned b = a % 8; b < (a % 8) + (1 << size) && b < 8; b++) begin
        int unsigned idx;
        idx = a - slot + b - a % 8;
        st[b] = 1'b1;
        img[idx] = d[8*b+:8];
      end
      data.push_back(d);
      strb.push_back(st);
    end
    resets = agent.resets;
    agent.write_burst(id[od_pkg::AXI_SLV_ID_W-1:0], start, size, kind, data, strb, resp);
    ok = (agent.resets == resets);
    if (!ok) begin
      aborted++;
      return;
    end
    if (resp != `OD_AXI_RESP_OKAY) begin
      $display("[axi-traffic] ERROR: narrow write at %08x size %0d burst %0d: response %0d", start,
               size, kind, resp);
      errors++;
    end
  endtask

  // One read burst; every byte of every beat's lanes compared with the slot image.
  task automatic narrow_read(int unsigned id, logic [31:0] slot, logic [31:0] start,
                             logic [2:0] size, logic [1:0] kind, int unsigned len,
                             ref logic [7:0] img[], output bit ok);
    logic [63:0] data[$];
    logic [1:0]  resp;
    int unsigned resets;
    resets = agent.resets;
    agent.read_burst(id[od_pkg::AXI_SLV_ID_W-1:0], start, 8'(len), size, kind, data, resp);
    ok = (agent.resets == resets);
    if (!ok) begin
      aborted++;
      return;
    end
    if (resp != `OD_AXI_RESP_OKAY) begin
      $display("[axi-traffic] ERROR: narrow read at %08x size %0d burst %0d: response %0d", start,
               size, kind, resp);
      errors++;
    end
    for (int unsigned i = 0; i <= len; i++) begin
      logic [31:0] a;
      a = burst_beat_addr(start, size, kind, len, i);
      for (int unsigned b = a % 8; b < (a % 8) + (1 << size) && b < 8; b++) begin
        int unsigned idx;
        idx = a - slot + b - a % 8;
        if (data[i][8*b+:8] !== img[idx]) begin
          if (errors < 10) begin
            $display("[axi-traffic] ERROR: narrow read at %08x beat %0d byte %0d: %02x, %s %02x",
                     start, i, b, data[i][8*b+:8], "expected", img[idx]);
          end
          errors++;
        end
      end
    end
  endtask

  // The narrow and WRAP checks on a slot of at least 64 bytes whose content is the pattern
  // of write_slot with gen: INCR writes of 8 bytes, 4 halfwords and 2 words from starts that
  // are not 8-byte aligned, within the first 32 bytes, read back with the same sizes; a WRAP
  // write of four 64-bit beats from the second doubleword of a 32-byte block and of four
  // 32-bit beats from the third word of a 16-byte block; WRAP reads of eight 64-bit beats
  // from the fourth doubleword of the 64-byte block and of two 32-bit beats; then the whole
  // slot read with INCR against the image.
  task automatic narrow_pass(int unsigned id, logic [31:0] slot, int unsigned gen);
    logic [7:0] img[];
    bit ok;
    img = new[slot_bytes()];
    for (int unsigned i = 0; i < slot_bytes(); i++) begin
      logic [63:0] d;
      d = pattern(slot + 8 * (i / 8), gen);
      img[i] = d[8*(i%8)+:8];
    end
    narrow_write(id, slot, slot + 3, 3'd0, `OD_AXI_BURST_INCR, 7, gen + 11, img, ok);
    if (!ok) return;
    narrow_write(id, slot, slot + 10, 3'd1, `OD_AXI_BURST_INCR, 3, gen + 23, img, ok);
    if (!ok) return;
    narrow_write(id, slot, slot + 20, 3'd2, `OD_AXI_BURST_INCR, 1, gen + 37, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot + 1, 3'd0, `OD_AXI_BURST_INCR, 15, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot + 6, 3'd1, `OD_AXI_BURST_INCR, 7, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot + 4, 3'd2, `OD_AXI_BURST_INCR, 5, img, ok);
    if (!ok) return;
    narrow_write(id, slot, slot + 8, 3'd3, `OD_AXI_BURST_WRAP, 3, gen + 41, img, ok);
    if (!ok) return;
    narrow_write(id, slot, slot + 40, 3'd2, `OD_AXI_BURST_WRAP, 3, gen + 53, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot + 24, 3'd3, `OD_AXI_BURST_WRAP, 7, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot + 44, 3'd2, `OD_AXI_BURST_WRAP, 1, img, ok);
    if (!ok) return;
    narrow_read(id, slot, slot, 3'd3, `OD_AXI_BURST_INCR, slot_bytes() / 8 - 1, img, ok);
    if (!ok) return;
    narrow_passes++;
  endtask

  task automatic prepare();
    bit ok;
    foreach (regions[g]) begin
      for (int unsigned s = 0; s < slots(); s++) write_slot(0, slot_addr(g, 1'b0, s), 0, ok);
    end
    if (narrow) begin
      logic [31:0] first;
      first = slot_addr(0, 1'b1, 0);
      write_slot(0, first, 0, ok);
      if (ok) narrow_pass(0, first, 0);
      if (narrow_passes == 0) begin
        $display("[axi-traffic] ERROR: the narrow and WRAP pass did not complete");
        errors++;
      end else begin
        $display("[axi-traffic] narrow and WRAP pass at %08x: %0d errors so far", first, errors);
      end
    end
  endtask

  task automatic writer(int unsigned w);
    int unsigned gen;
    int unsigned s;
    int unsigned g;
    bit ok;
    gen = 1;
    s = w;
    g = w % regions.size();
    while (!stop) begin
      // Writer w owns the slots s = w, w + writers(), ... of the write half.
      write_slot(w, slot_addr(g, 1'b1, s), gen, ok);
      if (!ok) continue;
      // Every fourth burst is read back, so that writes keep their own engine busy.
      if ((gen / 1000) % 4 == 0) read_slot(w, slot_addr(g, 1'b1, s), gen);
      // The narrow and WRAP pass on the slot just written (read back above, if at all).
      if (narrow && w == 0) narrow_pass(w, slot_addr(g, 1'b1, s), gen);
      gen += 1000;
      s = (s + writers() < slots()) ? s + writers() : w;
    end
  endtask

  task automatic reader(int unsigned r);
    int unsigned s;
    s = r % slots();
    while (!stop) begin
      read_slot(writers() + r, slot_addr(r % regions.size(), 1'b0, s), 0);
      s = (s + 1 < slots()) ? s + 1 : 0;
    end
  endtask

  function int unsigned writers();
    return (slots() < NumWriters) ? slots() : NumWriters;
  endfunction

  task automatic run();
    for (int unsigned w = 0; w < writers(); w++) begin
      fork
        automatic int unsigned wi = w;
        writer(wi);
      join_none
    end
    for (int unsigned r = 0; r < NumReaders; r++) begin
      fork
        automatic int unsigned ri = r;
        reader(ri);
      join_none
    end
  endtask
endclass
