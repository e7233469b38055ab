// od_dbg_check_cut: halt requests, single steps and breakpoints at a cut instruction on
// dbg_cut.S (+dbg_check=cut), from the debug-unit chapter (core-side integration: halt
// request, step and breakpoint at a CUT_PRED instruction). In each of the program's rounds the
// sequence writes the old words of cut_fn back (AXI slave, told to the model) in cut_delay_a
// and the new ones (cut_new) in cut_delay_b; then, once the countdown at cut_trigger has
// started:
//   rounds 0 .. Sweep-1: a halt request d = round core cycles later (the request reaches the
//     core some crossing cycles after that), DBG_DPC the model's next pc (for a halt in the
//     cut's window, the cut instruction's pc); every odd round then two single steps, each
//     retiring exactly one instruction at the model's next pc; resume;
//   the other rounds, in turn: a breakpoint on the cut instruction (cut_fn + 6), which halts
//     there once, cause breakpoint, and after the resume not again (the check is skipped until
//     the first issue that is not the CUT_PRED instruction); or a breakpoint on the
//     instruction before it (cut_fn + 4), then two steps: the first to the cut instruction, the
//     second executing it (it issues, is refetched and issues again: one instruction).
// The program checks every call's result; the scoreboard every retired instruction.
class od_dbg_check_cut extends od_dbg_check_base;
  localparam int unsigned Sweep = 64;
  localparam int unsigned CutOffset = 6;  // the 32-bit ADDI at halfword 3 of cut_fn

  function new(od_env env);
    super.new(env, "cut");
  endfunction

  // The word at addr (4-byte aligned, in the ITCM) through the AXI slave port, then in the
  // reference model's memory.
  task axi_word(input logic [31:0] addr, input logic [31:0] w);
    logic [63:0] data[$];
    logic [7:0] strb[$];
    logic [1:0] resp;
    data = {addr[2] ? {w, 32'h0} : {32'h0, w}};
    strb = {addr[2] ? 8'hF0 : 8'h0F};
    env.axi_mst.write_burst('0, {addr[31:3], 3'b000}, 3'd3, `OD_AXI_BURST_INCR, data, strb, resp);
    checks++;
    if (resp != `OD_AXI_RESP_OKAY) fail($sformatf("AXI write of %08x: response %0d", addr, resp));
    od_model_write_mem(addr, w);
  endtask

  virtual task body();
    int unsigned rounds;
    int unsigned fn;
    int unsigned cut_pc;
    int unsigned delay_a;
    int unsigned delay_b;
    int unsigned trigger;
    logic [31:0] old_w[2];
    logic [31:0] new_w[2];
    logic [31:0] dpc;
    logic [31:0] v;
    int unsigned at_cut;
    int unsigned before_cut;
    int unsigned after_cut;
    int unsigned dpc_count[int unsigned];
    fn = sym("cut_fn");
    cut_pc = fn + CutOffset;
    rounds = word(sym("cut_iters"));
    delay_a = sym("cut_delay_a");
    delay_b = sym("cut_delay_b");
    trigger = sym("cut_trigger");
    for (int k = 0; k < 2; k++) begin
      old_w[k] = word(fn + 4 + 4 * k);
      new_w[k] = word(sym("cut_new") + 4 * k);
    end
    at_cut = 0;
    before_cut = 0;
    after_cut = 0;

    for (int unsigned r = 0; r < rounds && !env.sb.failed; r++) begin
      string what;
      what = $sformatf("round %0d", r);
      wait_model_pc({what, ": old code"}, delay_a, 8);
      for (int k = 0; k < 2; k++) axi_word(fn + 4 + 4 * k, old_w[k]);
      wait_model_pc({what, ": new code"}, delay_b, 8);
      for (int k = 0; k < 2; k++) axi_word(fn + 4 + 4 * k, new_w[k]);
      if (r < Sweep) begin
        wait_model_pc({what, ": countdown"}, trigger, 8);
        repeat (r) @(posedge env.axi_mst.vif.clk_i);
        halt(what, dpc);
        $display("[dbg_check cut] %s: halt request %0d cycles after the countdown: DBG_DPC %08x",
                 what, r, dpc);
        if (dpc_count.exists(dpc - fn)) dpc_count[dpc-fn]++;
        else dpc_count[dpc-fn] = 1;
        // before: in the countdown, at the call or in cut_fn before the cut instruction
        if (dpc == cut_pc) at_cut++;
        else if (dpc - fn < CutOffset || dpc - trigger < 10) before_cut++;
        else after_cut++;
        if (r % 2 == 1) begin
          step({what, ": first step"}, dpc);
          $display("[dbg_check cut] %s: first step to %08x", what, dpc);
          step({what, ": second step"}, dpc);
          $display("[dbg_check cut] %s: second step to %08x", what, dpc);
        end
        resume();
      end else if (r % 2 == 0) begin
        // a breakpoint on the cut instruction: one halt there, none after the resume
        set_break(0, cut_pc, 1'b1);
        wait_halt({what, ": breakpoint on the cut instruction"}, CauseBreakpoint, 0, dpc);
        check({what, ": breakpoint DBG_DPC"}, dpc, cut_pc);
        resume();
        wait_model_pc({what, ": past the cut instruction"}, delay_a, 8);
        if (env.sb.failed) begin
          rd(A_STATUS, v);
          rd(A_DPC, dpc);
          $display("[dbg_check cut] %s: DBG_STATUS %08x DBG_DPC %08x model pc %08x", what, v, dpc,
                   od_model_get_pc());
        end
        rd(A_STATUS, v);
        check({what, ": DBG_STATUS after the resume from the breakpoint (running)"}, v & 32'hF,
              32'h0);
        set_break(0, cut_pc, 1'b0);
      end else begin
        // a breakpoint before it, then steps onto and over it
        set_break(0, cut_pc - 2, 1'b1);
        wait_halt({what, ": breakpoint before the cut instruction"}, CauseBreakpoint, 0, dpc);
        check({what, ": breakpoint DBG_DPC"}, dpc, cut_pc - 2);
        set_break(0, cut_pc - 2, 1'b0);
        step({what, ": step onto the cut instruction"}, dpc);
        check({what, ": DBG_DPC after the first step"}, dpc, cut_pc);
        step({what, ": step of the cut instruction"}, dpc);
        check({what, ": DBG_DPC after the second step"}, dpc, cut_pc + 4);
        resume();
      end
    end
    foreach (dpc_count[off]) begin
      $display("[dbg_check cut] halts at %08x: %0d", fn + off, dpc_count[off]);
    end
    $display("[dbg_check cut] halt requests: %0d before the cut instruction, %0d at it, %0d after",
             before_cut, at_cut, after_cut);
    // the sweep must span the cut: halts before, at and after the cut instruction
    check_true("the sweep never halted at the cut instruction", at_cut != 0);
    check_true("the sweep never halted before the cut instruction", before_cut != 0);
    check_true("the sweep never halted after the cut instruction", after_cut != 0);
    sync(1);
    resume();
  endtask
endclass
