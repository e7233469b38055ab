// od_axi_loader: program loading and read-back through od_top's AXI4 slave port.
//
// add_region scans one TCM (base, bytes) for the 64-bit words the ELF file covers (the words
// the backdoor loader writes, with the same data: full strobes, uncovered bytes zero) and
// cuts them into INCR bursts of contiguous words, 1 to MaxBeats beats, never across a 4 KB
// boundary. load writes every burst and readback reads every burst back and compares it with
// the ELF, both with NumIds parallel processes, one AXI ID each, so that several bursts are
// outstanding. check_slverr runs a write and a read burst just past the end of a TCM and
// checks SLVERR and read data 0. errors counts every mismatch.
class od_axi_loader;
  localparam int unsigned NumIds = 4;
  localparam int unsigned MaxBeats = 32;
  localparam int unsigned BoundaryBytes = 4096;

  od_axi_master_agent agent;
  logic [31:0] word_addr[$];
  logic [63:0] word_data[$];
  int unsigned burst_first[$];
  int unsigned burst_beats[$];
  int unsigned next_burst;
  int unsigned errors;
  int unsigned reads_checked;

  function new(od_axi_master_agent agent);
    this.agent = agent;
    errors = 0;
    reads_checked = 0;
  endfunction

  // Reads the ELF image's 64-bit word at addr; returns 1 if the ELF file covers any of it.
  static function bit elf_dword(input logic [31:0] addr, output logic [63:0] data);
    int unsigned lo;
    int unsigned hi;
    bit          found;
    found = 1'b0;
    if (od_tb_elf_word(addr, lo) != 0) found = 1'b1;
    if (od_tb_elf_word(addr + 32'd4, hi) != 0) found = 1'b1;
    data = {hi, lo};
    return found;
  endfunction

  // Collects the covered words of one TCM and cuts them into bursts of random length.
  function void add_region(logic [31:0] base, int unsigned bytes);
    logic [63:0] data;
    int unsigned first;
    int unsigned limit;
    for (int unsigned off = 0; off < bytes; off += 8) begin
      if (elf_dword(base + off, data)) begin
        first = word_addr.size();
        limit = $urandom_range(MaxBeats, 1);
        if (burst_first.size() == 0 || first == 0 ||
            word_addr[first-1] + 32'd8 != base + off ||
            ((base + off) % BoundaryBytes) == 0 ||
            burst_beats[burst_beats.size()-1] >= limit) begin
          burst_first.push_back(first);
          burst_beats.push_back(0);
        end
        word_addr.push_back(base + off);
        word_data.push_back(data);
        burst_beats[burst_beats.size()-1]++;
      end
    end
  endfunction

  function int unsigned words();
    return word_addr.size();
  endfunction

  // One process per ID takes the next burst until none is left.
  task automatic write_worker(int unsigned id);
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [1:0]  resp;
    int unsigned b;
    while (next_burst < burst_first.size()) begin
      b = next_burst;
      next_burst++;
      data.delete();
      strb.delete();
      for (int unsigned i = 0; i < burst_beats[b]; i++) begin
        data.push_back(word_data[burst_first[b]+i]);
        strb.push_back(8'hff);
      end
      agent.write_burst(id[od_pkg::AXI_SLV_ID_W-1:0], word_addr[burst_first[b]], 3'd3,
                        `OD_AXI_BURST_INCR, data, strb, resp);
      if (resp != `OD_AXI_RESP_OKAY) begin
        $display("[axi-load] ERROR: write burst at %08x (%0d beats): response %0d",
                 word_addr[burst_first[b]], burst_beats[b], resp);
        errors++;
      end
    end
  endtask

  task automatic read_worker(int unsigned id);
    logic [63:0] data[$];
    logic [1:0]  resp;
    int unsigned b;
    while (next_burst < burst_first.size()) begin
      b = next_burst;
      next_burst++;
      agent.read_burst(id[od_pkg::AXI_SLV_ID_W-1:0], word_addr[burst_first[b]],
                       8'(burst_beats[b] - 1), 3'd3, `OD_AXI_BURST_INCR, data, resp);
      if (resp != `OD_AXI_RESP_OKAY) begin
        $display("[axi-load] ERROR: read burst at %08x: response %0d", word_addr[burst_first[b]],
                 resp);
        errors++;
      end
      for (int unsigned i = 0; i < burst_beats[b]; i++) begin
        reads_checked++;
        if (data[i] !== word_data[burst_first[b]+i]) begin
          $display("[axi-load] ERROR: read back %08x: %016x, ELF %016x",
                   word_addr[burst_first[b]+i], data[i], word_data[burst_first[b]+i]);
          errors++;
        end
      end
    end
  endtask

  task automatic load();
    next_burst = 0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      fork
        automatic int unsigned wid = id;
        write_worker(wid);
      join_none
    end
    wait fork;
  endtask

  task automatic readback();
    next_burst = 0;
    for (int unsigned id = 0; id < NumIds; id++) begin
      fork
        automatic int unsigned rid = id;
        read_worker(rid);
      join_none
    end
    wait fork;
  endtask

  // Bursts wholly outside the TCMs, at the end of a TCM (base, bytes) (an AXI burst never
  // crosses a 4 KB boundary and every TCM ends on one, so a legal burst is either inside or
  // outside): a write and a read, each SLVERR; the read returns data 0. Run before readback,
  // which then shows that the refused write changed nothing.
  task automatic check_slverr(logic [31:0] base, int unsigned bytes);
    logic [63:0] data[$];
    logic [7:0]  strb[$];
    logic [63:0] rdata[$];
    logic [1:0]  resp;
    logic [31:0] addr;
    addr = base + bytes;
    for (int unsigned i = 0; i < 4; i++) begin
      data.push_back({32'hc0de_0000 | i, addr + 8 * i});
      strb.push_back(8'hff);
    end
    agent.write_burst(4'd1, addr, 3'd3, `OD_AXI_BURST_INCR, data, strb, resp);
    if (resp != `OD_AXI_RESP_SLVERR) begin
      $display("[axi-load] ERROR: write at %08x: response %0d, not SLVERR", addr, resp);
      errors++;
    end
    agent.read_burst(4'd2, addr, 8'd3, 3'd3, `OD_AXI_BURST_INCR, rdata, resp);
    if (resp != `OD_AXI_RESP_SLVERR) begin
      $display("[axi-load] ERROR: read at %08x: response %0d, not SLVERR", addr, resp);
      errors++;
    end
    foreach (rdata[i]) begin
      if (rdata[i] !== 64'h0) begin
        $display("[axi-load] ERROR: read at %08x, beat %0d: %016x, not 0", addr, i, rdata[i]);
        errors++;
      end
    end
  endtask
endclass
