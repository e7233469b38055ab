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
// loop's line present; the breakpoint disabled and a resume. A failure fails the scoreboard.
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
  localparam int unsigned GprWrite = 18;
  localparam logic [31:0] GprValue = 32'h5A5A_1234;

  od_env env;
  int unsigned loop_start;
  int unsigned loop_last;
  int unsigned data_addr;
  int unsigned steps;

  function new(od_env env);
    this.env = env;
    steps = 0;
  endfunction

  function bit enabled();
    return od_model_elf_symbol("dbg_loop_start", loop_start) != 0 && od_model_elf_symbol(
        "dbg_loop_last", loop_last) != 0 && od_model_elf_symbol("dbg_data", data_addr) != 0;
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
