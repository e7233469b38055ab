// od_dbg_check_ext: debug halts with an issued external load, on dbg_ext.S
// (+dbg_check=ext), from the timing chapter ("Accesses outside the DTCMs": a halt waits for
// an issued load from device memory, abandons an issued load from memory, and is taken
// before an access whose request has not left) and the debug-unit chapter. After each of the
// program's meeting points the debugger resumes, waits until the AXI memory agent has
// accepted the AR of the load at the program's label (its read count of the address
// rises), requests a halt while the read is outstanding (the program's slave latency is
// longer than the request takes) and resumes after its checks. Expected DBG_DPC: after the
// device load and the one instruction in E1 behind it, which drain (dx_dev + 8), the memory
// load itself (dx_mem: abandoned, nothing younger retires), and for the device load from the
// silent window the trap handler (ext_trap: the timeout's load access fault comes first);
// each also the reference model's next pc (wait_halt).
class od_dbg_check_ext extends od_dbg_check_base;
  localparam int unsigned ArWaitCycles = 20000;

  function new(od_env env);
    super.new(env, "ext");
  endfunction

  function int unsigned reads_of(logic [31:0] addr);
    return env.axi_mem.rd_count.exists(addr) ? env.axi_mem.rd_count[addr] : 0;
  endfunction

  // Waits until the agent has accepted n reads of addr in all (since the last reset).
  task wait_reads(input string what, input logic [31:0] addr, input int unsigned n);
    int unsigned c;
    bit seen;
    c = 0;
    seen = reads_of(addr) >= n;
    while (!seen && c < ArWaitCycles && !env.sb.failed) begin
      @(posedge env.axi_mst.vif.clk_i);
      c++;
      seen = reads_of(addr) >= n;
    end
    checks++;
    if (!seen) fail($sformatf("%s: no AR of %08x", what, addr));
  endtask

  // Resumes from meeting point n, halts while the load at label lbl reads addr (its n-th
  // read), and checks DBG_DPC against want.
  task halt_case(input int unsigned n, input string lbl, input logic [31:0] addr,
                 input int unsigned reads, input logic [31:0] want);
    logic [31:0] dpc;
    string what;
    what = $sformatf("halt during the load at %s", lbl);
    sync(n);
    resume();
    wait_reads(what, addr, reads);
    halt(what, dpc);
    check({what, ": DBG_DPC"}, dpc, want);
    resume();
  endtask

  virtual task body();
    int unsigned dev;
    dev = 32'hA000_0040;
    halt_case(1, "dx_dev", dev, 2, sym("dx_dev") + 8);
    halt_case(2, "dx_mem", sym("dx_mem_word"), 1, sym("dx_mem"));
    halt_case(3, "dx_silent", 32'hA000_2000, 1, sym("ext_trap"));
  endtask
endclass
