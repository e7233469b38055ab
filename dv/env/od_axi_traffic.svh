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

  task automatic prepare();
    bit ok;
    foreach (regions[g]) begin
      for (int unsigned s = 0; s < slots(); s++) write_slot(0, slot_addr(g, 1'b0, s), 0, ok);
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
