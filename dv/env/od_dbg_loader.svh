// od_dbg_loader: program load through the debug port (+load=apb): the core leaves reset with
// fetch_enable_i low and never gets it; the debugger halts it (debug-unit chapter, halt from
// any pipeline state, with fetch disabled: cause request, DBG_DPC the boot address, which is
// the model's first pc), writes every 32-bit word the ELF file covers in the TCMs through
// DBG_ACMD space 3, reads the first ReadBack of them back, and resumes, which starts fetch at
// the halted pc. Every APB response must be OKAY. A failure fails the scoreboard.
class od_dbg_loader;
  localparam logic [15:0] A_CTRL = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_DPC = 16'h00C;
  localparam logic [15:0] A_ACMD = 16'h010;
  localparam logic [15:0] A_AADDR = 16'h014;
  localparam logic [15:0] A_ADATA = 16'h018;
  localparam logic [31:0] AcmdMem = 32'h0003_0000;
  localparam logic [31:0] AcmdWrite = 32'h0100_0000;
  localparam int unsigned CauseRequest = 1;
  localparam int unsigned ReadBack = 16;
  localparam int unsigned HaltPolls = 1000;
  localparam int unsigned CrossingResetCycles = 16;  // debug clock cycles

  od_env env;
  logic [31:0] addrs[$];
  logic [31:0] datas[$];

  function new(od_env env);
    this.env = env;
  endfunction

  function void fail(string msg);
    env.sb.fail($sformatf("program load over APB: %s", msg));
  endfunction

  task wr(input logic [15:0] addr, input logic [31:0] data);
    bit err;
    env.apb.write(addr, data, err);
    if (err) fail($sformatf("write %03x = %08x: PSLVERR", addr, data));
  endtask

  task rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    env.apb.read(addr, data, err);
    if (err) fail($sformatf("read %03x: PSLVERR", addr));
  endtask

  // The words of one TCM that the ELF file covers.
  function void add_region(logic [31:0] base, int unsigned bytes);
    int unsigned w;
    for (int unsigned off = 0; off < bytes; off += 4) begin
      if (od_tb_elf_word(base + off, w) != 0) begin
        addrs.push_back(base + off);
        datas.push_back(w);
      end
    end
  endfunction

  task load();
    logic [31:0] st;
    logic [31:0] v;
    int unsigned n;
    n = 0;
    // the crossing leaves reset through both domains' reset synchronizers
    repeat (CrossingResetCycles) @(env.apb.vif.cb);
    wr(A_CTRL, 32'h1);
    do begin
      rd(A_STATUS, st);
      n++;
    end while (!st[0] && n < HaltPolls);
    if (!st[0]) begin
      fail("the core with fetch disabled did not halt");
      return;
    end
    if (st[3:1] != 3'(CauseRequest)) fail($sformatf("halt cause %0d", st[3:1]));
    rd(A_DPC, v);
    if (v != od_model_get_pc())
      fail($sformatf("DBG_DPC %08x, boot address %08x", v, od_model_get_pc()));
    foreach (addrs[i]) begin
      wr(A_AADDR, addrs[i]);
      wr(A_ADATA, datas[i]);
      wr(A_ACMD, AcmdMem | AcmdWrite);
    end
    for (int i = 0; i < ReadBack && i < addrs.size(); i++) begin
      wr(A_AADDR, addrs[i]);
      wr(A_ACMD, AcmdMem);
      rd(A_ADATA, v);
      if (v != datas[i]) fail($sformatf("%08x reads %08x, loaded %08x", addrs[i], v, datas[i]));
    end
    $display("[tb] loaded %0d words through the debug port", addrs.size());
    wr(A_CTRL, 32'h2);
    rd(A_STATUS, st);
    if (st[0]) fail("still halted after the resume");
  endtask
endclass
