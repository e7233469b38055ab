// od_rvfi_monitor: samples both retirement channels of od_top every cycle, in program order
// (slot 0 first), and passes each instruction to the scoreboard and the coverage collector.
// The channels are registered (they show in cycle n the instructions that left W in n-1), so
// the probes of cycle n-1 (od_core_probe_if) go to the scoreboard after the instructions.
// Optionally writes the commit trace, one line per instruction, in the reference model's
// trace format, up to and including the first store to the end-of-test word (tohost_addr).
class od_rvfi_monitor;
  virtual od_rvfi_if vif;
  virtual od_core_probe_if pvif;
  od_scoreboard sb;
  od_coverage cov;
  longint unsigned cycles;
  longint unsigned retired;
  int trace_fd;
  logic [31:0] tohost_addr;

  function new(virtual od_rvfi_if vif, virtual od_core_probe_if pvif, od_scoreboard sb,
               od_coverage cov);
    this.vif = vif;
    this.pvif = pvif;
    this.sb = sb;
    this.cov = cov;
    cycles = 0;
    retired = 0;
    trace_fd = 0;
    tohost_addr = '0;
  endfunction

  function void open_trace(string path);
    trace_fd = $fopen(path, "w");
    if (trace_fd == 0) $fatal(1, "cannot open trace file %s", path);
  endfunction

  // Trace line, the reference model's --trace format: pc and encoding in hex, then
  // " x<n>=<data>" for the integer destination, the same for the second destination,
  // " f<n>=<data>" for an FP destination, and " trap" for a trapped instruction.
  static function string trace_line(od_pkg::od_rvfi_t r);
    string s;
    s = $sformatf("%08x %08x", r.pc_rdata, r.insn);
    if (r.rd_addr != 0) s = {s, $sformatf(" x%0d=%08x", r.rd_addr, r.rd_wdata)};
    if (r.rd2_addr != 0) s = {s, $sformatf(" x%0d=%08x", r.rd2_addr, r.rd2_wdata)};
    if (r.frd_we) s = {s, $sformatf(" f%0d=%08x", r.frd_addr, r.frd_wdata)};
    if (r.trap) s = {s, " trap"};
    return s;
  endfunction

  task run();
    od_rvfi_txn t[od_pkg::NUM_SLOTS];
    od_pkg::od_rvfi_t r;
    logic [63:0] p_sync;
    bit p_entry;
    bit p_halted;
    bit p_serial;
    bit p_rd_req;
    logic [31:0] p_rd_addr;
    bit p_mispredict;
    logic [31:0] p_mispredict_pc;
    bit p_lb_fill;
    bit p_bus_err;
    logic [31:0] p_bus_err_addr;
    bit p_valid;
    p_valid = 0;
    forever begin
      @(vif.cb);
      if (vif.cb.rst_ni !== 1'b1) continue;
      cycles++;
      for (int s = 0; s < od_pkg::NUM_SLOTS; s++) begin
        t[s] = null;
        r = vif.cb.rvfi[s];
        if (r.valid !== 1'b1) continue;
        t[s] = new(r, s, cycles);
        retired++;
        if (trace_fd != 0) begin
          $fdisplay(trace_fd, "%s", trace_line(r));
          if (!r.trap && r.mem_wmask != 0 && r.mem_addr == tohost_addr) close();
        end
        if (sb != null) sb.check(t[s]);
        if (cov != null) cov.sample_insn(t[s]);
      end
      if (cov != null) cov.sample_cycle(t[0], t[1]);
`ifdef OD_COVERAGE
      if (cov != null) begin
        cov.sample_probe(
            pvif.cb.bp_valid === 1'b1, pvif.cb.bp_taken === 1'b1, pvif.cb.mispredict === 1'b1,
            pvif.cb.bp_ret === 1'b1, pvif.cb.sb_count, pvif.cb.lb_lookup === 1'b1,
            pvif.cb.lb_hit === 1'b1, pvif.cb.lb_fill === 1'b1, pvif.cb.lb_lock === 1'b1,
            pvif.cb.mst_ar === 1'b1, pvif.cb.mst_aw === 1'b1, pvif.cb.slv_aw === 1'b1,
            pvif.cb.slv_ar === 1'b1, pvif.cb.slv_burst, pvif.cb.slv_len, pvif.cb.slv_err === 1'b1);
      end
`endif
      if (sb != null && p_valid) begin
        sb.cycle(p_sync, p_entry, p_halted, p_serial, p_rd_req, p_rd_addr, p_mispredict,
                 p_mispredict_pc, p_lb_fill, p_bus_err, p_bus_err_addr);
      end
      p_sync = pvif.cb.irq_sync;
      p_entry = pvif.cb.entry === 1'b1;
      p_halted = pvif.cb.halted === 1'b1;
      p_serial = pvif.cb.serial_wait === 1'b1;
      p_rd_req = pvif.cb.rd_req === 1'b1;
      p_rd_addr = pvif.cb.rd_addr;
      p_mispredict = pvif.cb.mispredict === 1'b1;
      p_mispredict_pc = pvif.cb.mispredict_pc;
      p_bus_err = pvif.cb.bus_err === 1'b1;
      p_bus_err_addr = pvif.cb.bus_err_addr;
      p_lb_fill = pvif.cb.lb_fill === 1'b1;
      p_valid = 1;
    end
  endtask

  function void close();
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
  endfunction
endclass
