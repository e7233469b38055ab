// od_dbg_mem_sequence: debugger memory accesses at the top level (debug-unit chapter,
// registers DBG_ACMD space 3, memory timeout, memory-access router), for a program that
// defines dbgm_go (a flag it polls), dbgm_axi (four words in the AXI memory, the last one
// written by the debugger) and dbgm_tcm (a word in the X DTCM). While the program polls:
// a halt request; reads of the three AXI words, compared with the reference model; a write
// of the fourth (told to the model); a read of a device-window word whose answer comes later
// than DBG_MEM_TIMEOUT (the testbench's +axi_dev_latency), which must fail with PSLVERR
// after 1024 to 1024 + TimeoutSlack core cycles; then a TCM read, which the abandoned access
// must not hold (at most TcmBound core cycles); with the AXI slave's traffic running
// (+axi_traffic), every TCM access is timed against TcmBound too (the round-robin arbiter lets
// the slave pass at most one beat first); finally the write of dbgm_go (told to the model) and
// a resume. The program checks the written AXI word. +dbgm_no_timeout leaves the timeout out
// (a run of the traffic bound alone). A failure fails the scoreboard.
class od_dbg_mem_sequence;
  localparam logic [15:0] A_CTRL = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_DPC = 16'h00C;
  localparam logic [15:0] A_ACMD = 16'h010;
  localparam logic [15:0] A_AADDR = 16'h014;
  localparam logic [15:0] A_ADATA = 16'h018;
  localparam logic [31:0] AcmdMem = 32'h0003_0000;
  localparam logic [31:0] AcmdWrite = 32'h0100_0000;
  localparam longint MemTimeout = 1024;  // DBG_MEM_TIMEOUT, clk_i cycles
  // Crossing of the command and of the PSLVERR response: 4 crossing windows of the debug
  // clock (4 core cycles each) at most, as the unit testbench allows.
  localparam longint TimeoutSlack = 4 * 8 * 4;
  // A DBG_ACMD memory access to a TCM: 8 debug cycles for the transfer, the wait for one AXI
  // beat and the TCM's read, in core cycles.
  localparam longint TcmBound = 8 * 4 + 4;
  localparam logic [31:0] AxiWord = 32'hD0D0_1234;
  localparam int unsigned TcmReads = 16;

  od_env env;
  int unsigned go_addr;
  int unsigned axi_addr;
  int unsigned tcm_addr;
  int unsigned dev_addr;

  function new(od_env env);
    this.env = env;
    if (od_model_elf_symbol("dbgm_go", go_addr) == 0) go_addr = 0;
    if (od_model_elf_symbol("dbgm_axi", axi_addr) == 0) axi_addr = 0;
    if (od_model_elf_symbol("dbgm_tcm", tcm_addr) == 0) tcm_addr = 0;
    dev_addr = 32'hA000_0100;
  endfunction

  function bit enabled();
    return go_addr != 0 && axi_addr != 0 && tcm_addr != 0;
  endfunction

  function void fail(string msg);
    env.sb.fail($sformatf("debugger memory: %s", msg));
  endfunction

  task wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    env.apb.write(addr, data, err);
    if (err != expect_err)
      fail($sformatf("write %03x: PSLVERR %0b, expected %0b", addr, err, expect_err));
  endtask

  task rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    env.apb.read(addr, data, err);
    if (err) fail($sformatf("read %03x: PSLVERR", addr));
  endtask

  // One memory read; returns the data, PSLVERR and its time in core cycles (the DBG_ACMD
  // transfer that performs it).
  task mem_read(input logic [31:0] addr, output logic [31:0] data, output bit err,
                output longint cycles);
    logic [31:0] unused;
    longint t0;
    wr(A_AADDR, addr);
    t0 = env.mon.cycles;
    env.apb.transfer(1'b1, A_ACMD, AcmdMem, unused, err);
    cycles = env.mon.cycles - t0;
    data = '0;
    if (!err) rd(A_ADATA, data);
  endtask

  task mem_write(input logic [31:0] addr, input logic [31:0] data);
    wr(A_AADDR, addr);
    wr(A_ADATA, data);
    wr(A_ACMD, AcmdMem | AcmdWrite);
    od_model_write_mem(addr, data);
  endtask

  task timeout_read();
    logic [31:0] v;
    bit err;
    longint t;
    wr(A_STATUS, 32'h200);
    mem_read(dev_addr, v, err, t);
    $display("[dbg_mem] AXI read past the timeout: PSLVERR %0b after %0d core cycles", err, t);
    if (!err) fail("an AXI read slower than the timeout did not fail");
    if (t < MemTimeout || t > MemTimeout + TimeoutSlack) begin
      fail($sformatf(
           "timeout after %0d core cycles, expected %0d to %0d",
           t,
           MemTimeout,
           MemTimeout + TimeoutSlack
           ));
    end
    wr(A_STATUS, 32'h200);
  endtask

  task run();
    logic [31:0] v;
    logic [31:0] st;
    bit err;
    longint t;
    longint worst;
    repeat (40) @(env.apb.vif.cb);
    wr(A_CTRL, 32'h1);
    do rd(A_STATUS, st); while (!st[0] && !env.sb.failed);
    rd(A_DPC, v);
    if (v != od_model_get_pc()) fail($sformatf("DPC %08x, model pc %08x", v, od_model_get_pc()));
    // AXI memory through the bus interface unit
    for (int k = 0; k < 3; k++) begin
      mem_read(axi_addr + 4 * k, v, err, t);
      if (err) fail($sformatf("AXI read %08x: PSLVERR", axi_addr + 4 * k));
      if (v != od_model_read_mem(axi_addr + 4 * k)) begin
        fail($sformatf(
             "AXI read %08x: %08x, model %08x",
             axi_addr + 4 * k,
             v,
             od_model_read_mem(
                 axi_addr + 4 * k
             )
             ));
      end
    end
    mem_write(axi_addr + 12, AxiWord);
    mem_read(axi_addr + 12, v, err, t);
    if (err || v != AxiWord) fail($sformatf("AXI read-back %08x (PSLVERR %0b)", v, err));
    // an AXI read slower than the timeout: PSLVERR after the timeout (not with
    // +dbgm_no_timeout, a run of the traffic bound alone)
    if (!$test$plusargs("dbgm_no_timeout")) timeout_read();
    // a TCM read right after the abandoned access, then TCM reads under the AXI slave's
    // traffic (when the run has it)
    worst = 0;
    for (int k = 0; k < TcmReads; k++) begin
      mem_read(tcm_addr, v, err, t);
      if (err) fail($sformatf("TCM read %08x: PSLVERR", tcm_addr));
      if (v != od_model_read_mem(tcm_addr)) begin
        fail($sformatf("TCM read %08x: %08x, model %08x", tcm_addr, v, od_model_read_mem(tcm_addr)
             ));
      end
      if (k == 0 && !$test$plusargs("dbgm_no_timeout")) begin
        $display("[dbg_mem] TCM read after the abandoned AXI read: %0d core cycles (bound %0d)", t,
                 TcmBound);
        if (t > TcmBound) fail($sformatf("the abandoned AXI read held a TCM read %0d cycles", t));
      end else if (t > worst) begin
        worst = t;
      end
    end
    $display("[dbg_mem] TCM read: at most %0d core cycles over %0d reads (bound %0d)", worst,
             TcmReads - 1, TcmBound);
    if (worst > TcmBound) fail($sformatf("a TCM read took %0d core cycles", worst));
    mem_write(go_addr, 32'h1);
    wr(A_CTRL, 32'h2);
  endtask
endclass
