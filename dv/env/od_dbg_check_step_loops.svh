// od_dbg_check_step_loops: single steps through two nested hardware loops on
// dbg_step_loops.S (+dbg_check=step_loops), from the debug-unit chapter (a step retires
// exactly one instruction and halts with cause step) and the hardware-loop page (back edges
// and exits at the loop ends, the count step at commit). From meeting point 1 the debugger
// steps Steps times, which takes the program through every instruction of both loops: the
// inner loop's back edges and exits, the outer loop's back edge across the inner loop's
// end, and the outer loop's exit. Each step must retire exactly one instruction and halt at
// the reference model's next pc (od_dbg_check_base step); then the program runs on and
// checks its loop counts.
class od_dbg_check_step_loops extends od_dbg_check_base;
  localparam int unsigned Steps = 40;

  function new(od_env env);
    super.new(env, "step_loops");
  endfunction

  virtual task body();
    logic [31:0] dpc;
    int unsigned at;
    sync(1);
    at = sym("step_loops_end");
    for (int unsigned k = 0; k < Steps; k++) begin
      step($sformatf("step %0d", k), dpc);
      if (dpc == at) break;
    end
    check("the steps reached the end of the loops", dpc, at);
    resume();
  endtask
endclass
