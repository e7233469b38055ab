// od_lb_line_monitor: ITCM reads of a locked loop's lines, per iteration, for a program that
// defines the table lb_lines (words: n, the minimum number of iterations, the pc of the instruction
// whose retirement starts the count (the LB.LOCK before the loop), then n line addresses, the first
// the loop's head). Reads and back edges before that are not counted. The loop-buffer page's
// guarantee: a line executed while lock-on-fill is on is held from then on, so once a locked loop
// has run its first iteration none of its lines is read from the ITCM again, whatever else fills
// the buffer. Both ITCM core read ports count (the line port and the next-line port of a target in
// a line's last halfword), each read of a listed line in the grant cycle. An iteration starts when
// an instruction that does not trap retires with the loop's head as its next pc from inside one of
// the lines (a back edge; a return from an interrupt or a call of the loop does not count). At the
// end the monitor prints the reads of each iteration and fails the test when a line was read after
// the first back edge or when fewer back edges than the table's minimum were seen.
class od_lb_line_monitor;
  localparam int unsigned MaxLines = 16;
  localparam int unsigned MaxReport = 64;

  logic [31:0] lines[$];
  int unsigned min_iters;
  int unsigned iter;  // back edges seen: iteration iter + 1 runs
  int unsigned reads_in_iter[int unsigned];
  int unsigned late_reads;
  logic [31:0] start_pc;
  bit          started;

  function new();
    iter = 0;
    late_reads = 0;
    min_iters = 0;
    started = 0;
  endfunction

  // Reads the table from the ELF image; returns 0 when the program has none.
  function bit load();
    logic [31:0] tab;
    int unsigned n;
    int unsigned w;
    bit          found;
    tab = od_tb_elf_symbol("lb_lines");
    if (tab == 32'h0) return 0;
    found = od_tb_elf_word(tab, n) != 0;
    found &= od_tb_elf_word(tab + 4, min_iters) != 0;
    found &= od_tb_elf_word(tab + 8, start_pc) != 0;
    if (!found) begin
      $fatal(1, "lb_lines at %08x: table not in the ELF image", tab);
    end
    if (n == 0 || n > MaxLines) $fatal(1, "lb_lines: %0d lines (1 to %0d)", n, MaxLines);
    for (int unsigned i = 0; i < n; i++) begin
      if (od_tb_elf_word(tab + 12 + 4 * i, w) == 0) $fatal(1, "lb_lines: line %0d missing", i);
      lines.push_back({w[31:3], 3'b000});
    end
    return 1;
  endfunction

  function bit listed(logic [31:0] addr);
    foreach (lines[i]) begin
      if ({addr[31:3], 3'b000} == lines[i]) return 1;
    end
    return 0;
  endfunction

  // One granted ITCM read (either core port) of the cycle.
  function void read(logic [31:0] addr);
    if (!started || !listed(addr)) return;
    if (!reads_in_iter.exists(iter)) reads_in_iter[iter] = 0;
    reads_in_iter[iter]++;
    if (iter != 0) late_reads++;
  endfunction

  function void retire(od_pkg::od_rvfi_t r);
    if (r.trap === 1'b0 && r.pc_rdata == start_pc) started = 1;
    if (started && r.trap === 1'b0 && r.pc_wdata == lines[0] && listed(r.pc_rdata)) iter++;
  endfunction

  function void check(inout bit pass, inout string reason);
    string s;
    s = "";
    foreach (reads_in_iter[i]) begin
      if (i < MaxReport) s = {s, $sformatf(" %0d:%0d", i, reads_in_iter[i])};
    end
    $display("lb_lines iterations=%0d late_reads=%0d reads per iteration:%s", iter + 1, late_reads,
             s);
    if (pass && late_reads != 0) begin
      pass = 1'b0;
      reason = $sformatf("locked loop: %0d ITCM reads of its lines after the first iteration",
                         late_reads);
    end
    if (pass && !started) begin
      pass = 1'b0;
      reason = $sformatf("locked loop: the instruction at %08x never retired", start_pc);
    end
    if (pass && iter + 1 < min_iters) begin
      pass = 1'b0;
      reason = $sformatf("locked loop: %0d iterations seen, the program expects %0d", iter + 1,
                         min_iters);
    end
  endfunction
endclass
