// od_lb_pass_monitor: ITCM reads of a loop's lines in given passes, for a program that defines
// the table lb_passes (words: n, then n entries of seven words: start pc, end pc, occurrence k,
// first line address, end address (exclusive), minimum and maximum reads per line). An entry's
// window opens in the cycle of the k-th retirement of the instruction at the start pc (the
// testbench gives the retirements of a cycle before its reads, so the reads of that cycle
// count) and closes at the next retirement of the instruction at the end pc; while it is open,
// every granted read of either ITCM core port (the line port and the next-line port) of a line
// in [first, end) counts for that line. At the end every line of every entry must have been
// read at least the minimum and at most the maximum number of times, and every window must
// have opened and closed. A program shows with it that a pass hits the loop buffer (maximum 0:
// no ITCM read) or that a pass is served by the ITCM (minimum the iteration count: every line
// read in every iteration), which no cycle count shows: the loop buffer changes ITCM reads
// only (loop-buffer unit page).
class od_lb_pass_monitor;
  localparam int unsigned MaxPasses = 16;
  localparam int unsigned MaxLines = 16;
  localparam int unsigned EntryWords = 7;

  typedef struct {
    logic [31:0] start_pc;
    logic [31:0] end_pc;
    int unsigned occurrence;
    logic [31:0] line_lo;
    logic [31:0] line_hi;
    int unsigned min_reads;
    int unsigned max_reads;
    int unsigned starts_seen;
    bit open;
    bit closed;
    int unsigned reads[MaxLines];
  } pass_t;

  pass_t passes[$];

  // Reads the table from the ELF image; returns 0 when the program has none.
  function bit load();
    logic [31:0] tab;
    int unsigned n;
    int unsigned w[EntryWords];
    pass_t p;
    tab = od_tb_elf_symbol("lb_passes");
    if (tab == 32'h0) return 0;
    if (od_tb_elf_word(tab, n) == 0) begin
      $fatal(1, "lb_passes at %08x: table not in the ELF image", tab);
    end
    if (n == 0 || n > MaxPasses) $fatal(1, "lb_passes: %0d entries (1 to %0d)", n, MaxPasses);
    for (int unsigned i = 0; i < n; i++) begin
      for (int unsigned k = 0; k < EntryWords; k++) begin
        if (od_tb_elf_word(tab + 4 + 4 * (EntryWords * i + k), w[k]) == 0) begin
          $fatal(1, "lb_passes: entry %0d word %0d missing", i, k);
        end
      end
      p.start_pc = w[0];
      p.end_pc = w[1];
      p.occurrence = w[2];
      p.line_lo = {w[3][31:3], 3'b000};
      p.line_hi = w[4];
      p.min_reads = w[5];
      p.max_reads = w[6];
      p.starts_seen = 0;
      p.open = 0;
      p.closed = 0;
      foreach (p.reads[l]) p.reads[l] = 0;
      if (p.occurrence == 0 || p.line_hi <= p.line_lo ||
          ((p.line_hi - p.line_lo + 7) >> 3) > MaxLines || p.min_reads > p.max_reads) begin
        $fatal(1, "lb_passes: entry %0d malformed", i);
      end
      passes.push_back(p);
    end
    return 1;
  endfunction

  // One granted ITCM read (either core port) of the cycle.
  function void read(logic [31:0] addr);
    foreach (passes[i]) begin
      if (passes[i].open && addr >= passes[i].line_lo && addr < passes[i].line_hi) begin
        passes[i].reads[(addr-passes[i].line_lo)>>3]++;
      end
    end
  endfunction

  // One retired instruction (not trapped).
  function void retire(od_pkg::od_rvfi_t r);
    if (r.trap !== 1'b0) return;
    foreach (passes[i]) begin
      if (r.pc_rdata == passes[i].start_pc && !passes[i].closed) begin
        passes[i].starts_seen++;
        if (passes[i].starts_seen == passes[i].occurrence) passes[i].open = 1;
      end
      if (r.pc_rdata == passes[i].end_pc && passes[i].open) begin
        passes[i].open = 0;
        passes[i].closed = 1;
      end
    end
  endfunction

  function void check(inout bit pass, inout string reason);
    string s;
    int unsigned lines;
    foreach (passes[i]) begin
      lines = (passes[i].line_hi - passes[i].line_lo + 7) >> 3;
      s = "";
      for (int unsigned l = 0; l < lines; l++) s = {s, $sformatf(" %0d", passes[i].reads[l])};
      $display("lb_passes %0d: lines %08x..%08x closed=%0d reads per line:%s (allowed %0d..%0d)",
               i, passes[i].line_lo, passes[i].line_hi, passes[i].closed, s, passes[i].min_reads,
               passes[i].max_reads);
      if (pass && !passes[i].closed) begin
        pass = 1'b0;
        reason = $sformatf("lb_passes %0d: the window %08x to %08x (occurrence %0d) never closed",
                           i, passes[i].start_pc, passes[i].end_pc, passes[i].occurrence);
      end
      for (int unsigned l = 0; l < lines; l++) begin
        if (pass && (passes[i].reads[l] < passes[i].min_reads ||
                     passes[i].reads[l] > passes[i].max_reads)) begin
          pass = 1'b0;
          reason = $sformatf("lb_passes %0d: line %08x read %0d times (allowed %0d to %0d)", i,
                             passes[i].line_lo + 8 * l, passes[i].reads[l], passes[i].min_reads,
                             passes[i].max_reads);
        end
      end
    end
  endfunction
endclass
