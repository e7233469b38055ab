// od_dbg_sequence: debug-unit scenario of the top-level test, on the APB agent.
//
// For a program that defines dbg_loop_start and dbg_loop_last (a hardware loop whose body
// ends at dbg_loop_last) and dbg_data (a data word): a halt request while the program runs
// (cause request, resume pc equal to the model's next pc, a register read equal to the
// model's), a register access while running (refused), a resume; a breakpoint on
// dbg_loop_last (cause breakpoint, resume pc there), GPR reads, a GPR write (x18, told to the
// model with od_model_set_reg), a memory read of dbg_data; single steps across the loop end
// (the halted pc becomes dbg_loop_start) and through the body, each halting with cause step
// at the model's next pc; every loop-buffer entry read twice with equal results and the
// loop's line present; the breakpoint disabled and a resume. For a program that defines
// dbg_feat_go (debug_features), run_features: a halt while the program waits on dbg_go, register
// access through instruction injection (FP registers, CSRs, accumulators, pointer registers, the
// program buffer, the refused and trapping cases), watchpoints on an X load, the Y word of a dual
// load and a masked store address, debugger AXI accesses with a read slower than the memory timeout
// followed at once by a TCM read, and the EBREAK halt. Helpers for other scenarios: acmd_read,
// acmd_write, exec_progbuf, set_watch, set_ctrl_bits, halt_load_run. A failure fails the
// scoreboard.
class od_dbg_sequence;
  localparam logic [15:0] A_CTRL = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_DPC = 16'h00C;
  localparam logic [15:0] A_ACMD = 16'h010;
  localparam logic [15:0] A_AADDR = 16'h014;
  localparam logic [15:0] A_ADATA = 16'h018;
  localparam logic [15:0] A_COUNT = 16'h01C;
  localparam logic [15:0] A_BP_ADDR0 = 16'h020;
  localparam logic [15:0] A_BP_CTRL0 = 16'h024;
  localparam logic [15:0] A_LB_INDEX = 16'h060;
  localparam logic [15:0] A_LB_TAG = 16'h064;
  localparam logic [15:0] A_LB_DATA0 = 16'h068;
  localparam logic [15:0] A_LB_DATA1 = 16'h06C;
  localparam logic [15:0] A_WP_ADDR0 = 16'h040;  // WP_ADDR[k] at + 8k, WP_CTRL[k] at + 8k + 4
  localparam logic [15:0] A_PROGBUF = 16'h070;
  localparam logic [15:0] A_WP_MASK0 = 16'h080;  // WP_MASK[k] at + 4k
  // DBG_ACMD spaces and DBG_STATUS causes of the debug-unit chapter
  localparam int unsigned S_GPR = 0;
  localparam int unsigned S_FPR = 1;
  localparam int unsigned S_CSR = 2;
  localparam int unsigned S_MEM = 3;
  localparam int unsigned S_ACC_LO = 4;
  localparam int unsigned S_ACC_HI = 5;
  localparam int unsigned S_PTR = 6;
  localparam int unsigned S_PROG = 12;
  localparam int unsigned C_REQ = 1;
  localparam int unsigned C_WP = 4;
  localparam int unsigned C_EBREAK = 5;
  localparam int unsigned C_RESET = 6;
  localparam int unsigned GprWrite = 18;
  localparam logic [31:0] GprValue = 32'h5A5A_1234;

  od_env env;
  int unsigned loop_start;
  int unsigned loop_last;
  int unsigned data_addr;
  int unsigned steps;
  int unsigned feat_go;
  logic [31:0] ctrl_keep;  // DBG_CTRL state bits kept by every CTRL write (EBREAK_HALT, ...)

  function new(od_env env);
    this.env = env;
    steps = 0;
    ctrl_keep = '0;
  endfunction

  function bit enabled();
    if (od_model_elf_symbol("dbg_feat_go", feat_go) != 0) return 1'b1;
    if (od_model_elf_symbol("dbg_loop_start", loop_start) == 0) return 1'b0;
    if (od_model_elf_symbol("dbg_loop_last", loop_last) == 0) return 1'b0;
    return od_model_elf_symbol("dbg_data", data_addr) != 0;
  endfunction

  function void fail(string msg);
    if (!env.sb.failed) env.sb.fail({"debug: ", msg});
  endfunction

  task wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    env.apb.write(addr, data, err);
    if (err != expect_err) fail($sformatf("write %03x = %08x: pslverr %0d", addr, data, err));
  endtask

  task rd(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    env.apb.read(addr, data, err);
    if (err) fail($sformatf("read %03x: pslverr", addr));
  endtask

  // Polls DBG_STATUS until HALTED; checks the cause and that DBG_DPC is the model's next pc.
  task wait_halted(input int unsigned cause, output logic [31:0] dpc);
    logic [31:0] st;
    int unsigned n;
    n = 0;
    do begin
      rd(A_STATUS, st);
      n++;
    end while (!st[0] && n < 20000 && !env.sb.failed);
    if (!st[0]) begin
      fail("no halt");
      dpc = '0;
      return;
    end
    if (st[3:1] != 3'(cause)) fail($sformatf("halt cause %0d, expected %0d", st[3:1], cause));
    rd(A_DPC, dpc);
    if (dpc != od_model_get_pc()) begin
      fail($sformatf("DPC %08x, model pc %08x", dpc, od_model_get_pc()));
    end
  endtask

  task read_gpr(input int unsigned r, output logic [31:0] v);
    wr(A_ACMD, 32'(r));
    rd(A_ADATA, v);
    if (v != od_model_get_reg(r)) begin
      fail($sformatf("x%0d reads %08x, model %08x", r, v, od_model_get_reg(r)));
    end
  endtask

  task step(input int unsigned expect_pc);
    logic [31:0] dpc;
    wr(A_CTRL, 32'h6);
    wait_halted(2, dpc);
    steps++;
    if (dpc != expect_pc)
      fail($sformatf("step %0d: DPC %08x, expected %08x", steps, dpc, expect_pc));
  endtask

  // ------------------------------------------------------------------------------------------
  // Helpers of the register map (debug-unit chapter)
  // ------------------------------------------------------------------------------------------
  // DBG_CTRL write with the kept state bits (EBREAK_HALT [3], HALT_ON_RESET [4]).
  task ctrl(input logic [31:0] bits, input bit expect_err = 1'b0);
    wr(A_CTRL, bits | ctrl_keep, expect_err);
  endtask

  task set_ctrl_bits(input bit ebreak_halt, input bit halt_on_reset);
    ctrl_keep = {27'b0, halt_on_reset, ebreak_halt, 3'b000};
    ctrl(32'h0);
  endtask

  // One DBG_ACMD access; err is its PSLVERR.
  task acmd_read(input int unsigned space, input int unsigned num, output logic [31:0] v,
                 output bit err);
    env.apb.write(A_ACMD, {12'h000, 4'(space), 16'(num)}, err);
    v = '0;
    if (!err) rd(A_ADATA, v);
  endtask

  task acmd_write(input int unsigned space, input int unsigned num, input logic [31:0] v,
                  output bit err);
    wr(A_ADATA, v);
    env.apb.write(A_ACMD, {7'h00, 1'b1, 4'h0, 4'(space), 16'(num)}, err);
  endtask

  // Executes instr from the program buffer; with we its rs1 operand is din; dout is DBG_ADATA
  // afterwards (its integer result, or din when it wrote no integer register).
  task exec_progbuf(input logic [31:0] instr, input bit we, input logic [31:0] din,
                    output logic [31:0] dout, output bit err);
    wr(A_PROGBUF, instr);
    wr(A_ADATA, din);
    env.apb.write(A_ACMD, {7'h00, we, 4'h0, 4'(S_PROG), 16'h0}, err);
    rd(A_ADATA, dout);
  endtask

  // Watchpoint k: address, mask (1: don't care), kind [0] loads, [1] stores; 0 disables.
  task set_watch(input int unsigned k, input logic [31:0] addr, input logic [31:0] mask,
                 input logic [1:0] kind);
    wr(A_WP_ADDR0 + 16'(8 * k), addr);
    wr(A_WP_MASK0 + 16'(4 * k), mask);
    wr(A_WP_ADDR0 + 16'(8 * k + 4), {29'b0, kind, (kind != 2'b00)});
  endtask

  // Polls DBG_STATUS for HALTED with the given cause and index; dpc is DBG_DPC. The model's pc
  // is not compared (for halts the model does not follow, out of reset).
  task wait_halted_any(input int unsigned cause, input int unsigned index, output logic [31:0] dpc);
    logic [31:0] st;
    int unsigned n;
    n = 0;
    do begin
      rd(A_STATUS, st);
      n++;
    end while (!st[0] && n < 20000 && !env.sb.failed);
    dpc = '0;
    if (!st[0]) begin
      fail("no halt");
      return;
    end
    if (st[3:1] != 3'(cause) || st[5:4] != 2'(index)) begin
      fail($sformatf("halt cause %0d index %0d, expected %0d %0d", st[3:1], st[5:4], cause, index));
    end
    rd(A_DPC, dpc);
  endtask

  // A core that waits out of reset (fetch disabled, or HALT_ON_RESET): halt it, write words
  // into memory from addr on (the ITCM: the program), set the resume pc and resume.
  task halt_load_run(input logic [31:0] addr, input logic [31:0] words[$], input logic [31:0] entry,
                     input int unsigned cause = 1);
    logic [31:0] dpc;
    if (cause == C_REQ) ctrl(32'h1);
    wait_halted_any(cause, 0, dpc);
    foreach (words[i]) begin
      wr(A_AADDR, addr + 32'(4 * i));
      wr(A_ADATA, words[i]);
      wr(A_ACMD, 32'h0103_0000);
    end
    wr(A_DPC, entry);
    ctrl(32'h2);
  endtask

  // ------------------------------------------------------------------------------------------
  // debug_features: injection, watchpoints, EBREAK
  // ------------------------------------------------------------------------------------------
  task check_read(input int unsigned space, input int unsigned num, input logic [31:0] want,
                  input string what);
    logic [31:0] v;
    bit err;
    acmd_read(space, num, v, err);
    if (err) fail($sformatf("%s: read failed", what));
    else if (v != want) fail($sformatf("%s reads %08x, expected %08x", what, v, want));
  endtask

  // One memory access through DBG_ACMD space 3; returns its PSLVERR and its APB time in ps.
  task mem_access(input logic [31:0] addr, input bit we, input logic [31:0] wdata,
                  output logic [31:0] rdata, output bit err, output longint t);
    longint t0;
    wr(A_AADDR, addr);
    if (we) wr(A_ADATA, wdata);
    t0 = $time;
    env.apb.write(A_ACMD, {7'h00, we, 4'h0, 4'(S_MEM), 16'h0}, err);
    t = $time - t0;
    rdata = '0;
    if (!err && !we) rd(A_ADATA, rdata);
  endtask

  task axi_accesses(input logic [31:0] tcm_addr);
    logic [31:0] v;
    logic [31:0] mem_addr;
    bit err;
    longint t;
    longint t_tmo;
    longint t_tcm;
    int unsigned latency_was;
    mem_addr = env.axi_mem.mem_base + 32'h0000_F000;
    mem_access(mem_addr, 1'b1, 32'hD0D0_1234, v, err, t);
    if (err) fail("AXI memory write failed");
    mem_access(mem_addr, 1'b0, 32'h0, v, err, t);
    if (err || v != 32'hD0D0_1234) fail($sformatf("AXI memory reads %08x err %0d", v, err));
    mem_access(32'hB000_0000, 1'b0, 32'h0, v, err, t);
    if (!err) fail("AXI read outside every window did not fail");
    // A device read slower than the timeout (1024 core cycles).
    latency_was = env.axi_mem.io_latency;
    env.axi_mem.io_latency = 3000;
    mem_access(env.axi_mem.io_base, 1'b0, 32'h0, v, err, t_tmo);
    env.axi_mem.io_latency = latency_was;
    if (!err) fail("device read slower than the timeout did not fail");
    mem_access(tcm_addr, 1'b0, 32'h0, v, err, t_tcm);
    if (err || v != od_model_read_mem(tcm_addr)) begin
      fail($sformatf("TCM read after an abandoned AXI read: %08x err %0d", v, err));
    end
    if (t_tcm > 400_000) begin
      fail($sformatf("TCM read behind an abandoned AXI read took %0d ps", t_tcm));
    end
    repeat (1000) @(env.apb.vif.cb);
    mem_access(mem_addr, 1'b0, 32'h0, v, err, t);
    if (err || v != 32'hD0D0_1234) fail($sformatf("AXI read after the timeout: %08x", v));
    wr(A_STATUS, 32'h200);
    $display("[dbg] AXI: timeout after %0d ns, the next TCM read in %0d ns", t_tmo / 1000,
             t_tcm / 1000);
  endtask

  task run_features();
    logic [31:0] v;
    logic [31:0] orig;
    logic [31:0] orig_hi;
    logic [31:0] dpc;
    logic [31:0] st;
    bit err;
    int unsigned sym;
    int unsigned wp_y;
    int unsigned x_addr;
    int unsigned y_addr;
    int unsigned st_addr;
    int unsigned ebreak_pc;
    int unsigned ptr6_addr;
    int unsigned wait_pc;
    void'(od_model_elf_symbol("dbg_wp_x", x_addr));
    void'(od_model_elf_symbol("dbg_wp_y", y_addr));
    void'(od_model_elf_symbol("dbg_wp_st", st_addr));
    void'(od_model_elf_symbol("dbg_ebreak", ebreak_pc));
    void'(od_model_elf_symbol("dbg_ptr6", ptr6_addr));

    // Halt while the program polls dbg_go: once the model has reached the polling loop (two
    // instructions at dbg_wait_go), after the program has set the registers the debugger reads.
    void'(od_model_elf_symbol("dbg_wait_go", wait_pc));
    for (int unsigned n = 0; n < 20000; n++) begin
      @(env.apb.vif.cb);
      if ((od_model_get_pc() - wait_pc) < 32'd8) break;
    end
    ctrl(32'h1);
    wait_halted(C_REQ, dpc);

    // FP registers: f5 as the program set it; f6 written, told to the model, read back.
    check_read(S_FPR, 5, od_model_get_freg(5), "f5");
    acmd_write(S_FPR, 6, 32'h4049_0FDB, err);
    if (err) fail("f6 write failed");
    od_model_set_freg(6, 32'h4049_0FDB);
    check_read(S_FPR, 6, 32'h4049_0FDB, "f6");
    // CSRs: mscratch written and read back; an absent CSR traps: PSLVERR.
    check_read(S_CSR, 32'h340, od_model_get_csr(32'h340), "mscratch");
    acmd_write(S_CSR, 32'h340, 32'h5EED_0001, err);
    if (err) fail("mscratch write failed");
    od_model_set_csr(32'h340, 32'h5EED_0001);
    check_read(S_CSR, 32'h340, 32'h5EED_0001, "mscratch");
    acmd_read(S_CSR, 32'h7FF, v, err);
    if (!err) fail("absent CSR 0x7FF read did not fail");
    wr(A_STATUS, 32'h200);
    // Accumulators: a1 as the program set it; a2 written and read back, then restored.
    check_read(S_ACC_LO, 1, od_model_get_acc_lo(1), "a1[31:0]");
    check_read(S_ACC_HI, 1, od_model_get_acc_hi(1), "a1[39:32]");
    acmd_read(S_ACC_LO, 2, orig, err);
    acmd_read(S_ACC_HI, 2, orig_hi, err);
    acmd_write(S_ACC_LO, 2, 32'h8000_1234, err);
    check_read(S_ACC_HI, 2, 32'hFF, "a2[39:32] after ACC.WLO of a negative word");
    acmd_write(S_ACC_HI, 2, 32'h5A, err);
    check_read(S_ACC_LO, 2, 32'h8000_1234, "a2[31:0]");
    check_read(S_ACC_HI, 2, 32'h5A, "a2[39:32]");
    acmd_write(S_ACC_LO, 2, orig, err);
    acmd_write(S_ACC_HI, 2, orig_hi, err);
    check_read(S_ACC_LO, 2, od_model_get_acc_lo(2), "a2[31:0] restored");
    check_read(S_ACC_HI, 2, od_model_get_acc_hi(2), "a2[39:32] restored");
    // Pointer registers: p0 = dbg_wp_x; p5 written, read back, restored. Every field of p6
    // (p, m, b, l, mode: spaces 6..10) as the program set it, then written with the values
    // the program checks after the resume (dbg_ptr6), told to the model and read back.
    check_read(S_PTR, 0, x_addr, "p0");
    acmd_read(S_PTR, 5, orig, err);
    acmd_write(S_PTR, 5, 32'h0000_1230, err);
    if (err) fail("p5 write failed");
    check_read(S_PTR, 5, 32'h0000_1230, "p5");
    acmd_write(S_PTR, 5, orig, err);
    for (int unsigned f = 0; f < 5; f++) begin
      check_read(S_PTR + f, 6, od_model_get_ptr(f, 6), $sformatf("p6 field %0d", f));
    end
    for (int unsigned f = 0; f < 5; f++) begin
      v = od_model_read_mem(ptr6_addr + 4 * f);
      acmd_write(S_PTR + f, 6, v, err);
      if (err) fail($sformatf("p6 field %0d write failed", f));
      od_model_set_ptr(f, 6, v);
    end
    for (int unsigned f = 0; f < 5; f++) begin
      check_read(S_PTR + f, 6, od_model_get_ptr(f, 6), $sformatf("p6 field %0d written", f));
    end
    // Program buffer: ADDI x7, x3, 5 with rs1 = DBG_ADATA; ADD x7, x0, x3 with its own
    // operands; neither writes x7; ECALL traps: PSLVERR.
    exec_progbuf(32'h0051_8393, 1'b1, 32'd100, v, err);
    if (err || v != 32'd105) fail($sformatf("program buffer ADDI: %08x err %0d", v, err));
    exec_progbuf(32'h0030_03B3, 1'b0, 32'd0, v, err);
    if (err || v != od_model_get_reg(3)) fail($sformatf("program buffer ADD: %08x", v));
    read_gpr(7, v);
    exec_progbuf(32'h0000_0073, 1'b0, 32'd0, v, err);
    if (!err) fail("program buffer ECALL did not fail");
    wr(A_STATUS, 32'h200);
    rd(A_DPC, v);
    if (v != dpc) fail($sformatf("DPC %08x changed by the injections (was %08x)", v, dpc));

    // Watchpoints: the X load, the Y word of the dual load (the last watchpoint), a store
    // matched only under the mask.
    wp_y = 0;
    env.apb.write(A_WP_ADDR0 + 16'd8, 32'h0, err);
    if (!err) wp_y = 1;
    set_watch(0, x_addr, 32'h0, 2'b01);
    wr(A_AADDR, feat_go);
    wr(A_ADATA, 32'h1);
    wr(A_ACMD, 32'h0103_0000);
    od_model_write_mem(feat_go, 32'h1);
    ctrl(32'h2);
    wait_halted(C_WP, dpc);
    rd(A_STATUS, st);
    if (st[5:4] != 2'd0) fail("X watchpoint index");
    set_watch(0, 32'h0, 32'h0, 2'b00);
    set_watch(wp_y, y_addr, 32'h0, 2'b11);
    ctrl(32'h2);
    wait_halted(C_WP, dpc);
    rd(A_STATUS, st);
    if (st[5:4] != 2'(wp_y)) fail($sformatf("Y watchpoint index %0d", st[5:4]));
    set_watch(wp_y, 32'h0, 32'h0, 2'b00);
    set_watch(0, st_addr ^ 32'h40, 32'h40, 2'b10);
    ctrl(32'h2);
    wait_halted(C_WP, dpc);
    set_watch(0, 32'h0, 32'h0, 2'b00);

    // Debugger AXI accesses: a write and read-back in the AXI memory, a read of an address
    // outside every window (SLVERR: PSLVERR), and a device read slower than the memory
    // timeout (PSLVERR after it), after which a TCM read completes at once and, once the late
    // response has come, an AXI read again.
    axi_accesses(x_addr);

    // EBREAK halt: halted at the EBREAK; with the halt off again it traps to the program's
    // handler, which skips it.
    set_ctrl_bits(1'b1, 1'b0);
    ctrl(32'h2);
    wait_halted(C_EBREAK, dpc);
    if (dpc != ebreak_pc) fail($sformatf("EBREAK DPC %08x, expected %08x", dpc, ebreak_pc));
    rd(A_CTRL, v);
    if (v[3] != 1'b1) fail("CTRL.EBREAK_HALT does not read 1");
    ctrl_keep = '0;
    ctrl(32'h2);
    $display("[dbg] injection, watchpoints (Y on %0d), EBREAK halt: done", wp_y);
  endtask

  task run();
    logic [31:0] v;
    logic [31:0] dpc;
    logic [31:0] st;
    logic [31:0] tag [$];
    logic [31:0] d0 [$];
    logic [31:0] d1 [$];
    bit err;
    bit found;
    int unsigned n;

    if (feat_go != 0) begin
      run_features();
      return;
    end
    // Halt request while the program runs.
    repeat (60) @(env.apb.vif.cb);
    wr(A_ACMD, 32'd19, 1'b1);  // refused while running
    wr(A_STATUS, 32'h200);  // clear ERR
    wr(A_CTRL, 32'h1);
    wait_halted(1, dpc);
    read_gpr(19, v);
    read_gpr(11, v);
    wr(A_CTRL, 32'h2);
    rd(A_STATUS, st);
    if (st[0]) fail("still halted after resume");

    // Breakpoint on the loop's last instruction.
    wr(A_BP_ADDR0, loop_last);
    wr(A_BP_CTRL0, 32'h1);
    wait_halted(3, dpc);
    if (dpc != loop_last) fail($sformatf("breakpoint DPC %08x, expected %08x", dpc, loop_last));
    read_gpr(19, v);
    read_gpr(21, v);
    wr(A_ADATA, GprValue);
    wr(A_ACMD, 32'h0100_0000 | 32'(GprWrite));
    od_model_set_reg(GprWrite, GprValue);
    read_gpr(GprWrite, v);
    if (v != GprValue) fail($sformatf("x%0d reads %08x after the write", GprWrite, v));
    // Memory read of the data word.
    wr(A_AADDR, data_addr);
    wr(A_ACMD, 32'h0003_0000);
    rd(A_ADATA, v);
    if (v != od_model_read_mem(data_addr) || v != 32'hCAFE_F00D) begin
      fail($sformatf(
           "memory %08x reads %08x, model %08x", data_addr, v, od_model_read_mem(data_addr)));
    end

    // Single steps: across the loop end, then through the body and across it again.
    step(loop_start);
    step(loop_start + 4);
    step(loop_last);
    step(loop_start);
    step(loop_start + 4);

    // Loop-buffer inspection: every entry twice, equal, and the loop's line present.
    found = 1'b0;
    n = 0;
    for (int pass_i = 0; pass_i < 2; pass_i++) begin
      for (int unsigned i = 0; i < 256; i++) begin
        env.apb.write(A_LB_INDEX, 32'(i), err);
        if (err) break;
        rd(A_LB_TAG, v);
        if (pass_i == 0) begin
          tag.push_back(v);
          rd(A_LB_DATA0, v);
          d0.push_back(v);
          rd(A_LB_DATA1, v);
          d1.push_back(v);
          if (tag[i][0] && tag[i][31:3] == loop_start[31:3]) found = 1'b1;
          n++;
        end else begin
          if (v != tag[i]) fail($sformatf("LB entry %0d tag %08x then %08x", i, tag[i], v));
          rd(A_LB_DATA0, v);
          if (v != d0[i]) fail($sformatf("LB entry %0d data0 changed", i));
          rd(A_LB_DATA1, v);
          if (v != d1[i]) fail($sformatf("LB entry %0d data1 changed", i));
        end
      end
    end
    wr(A_STATUS, 32'h200);
    if (n < 8) fail($sformatf("only %0d loop-buffer entries readable", n));
    if (!found) fail($sformatf("no valid loop-buffer entry for line %08x", loop_start));
    rd(A_COUNT, v);
    if (v[15:0] != 16'(2 + steps) || v[31:16] != 16'(steps)) begin
      fail($sformatf("DBG_COUNT %08x after %0d steps", v, steps));
    end

    // Disable the breakpoint and resume; the program runs to its end.
    wr(A_BP_CTRL0, 32'h0);
    wr(A_CTRL, 32'h2);
    $display("[dbg] halt, breakpoint, %0d steps, %0d loop-buffer entries: done", steps, n);
  endtask
endclass
