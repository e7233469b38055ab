// od_fpu_tb_pipe: the FPU's pipeline timing as the interface specification states it (the
// od_fpu header): which vector sits in E2 and in W, and for how many cycles FDIV.S/FSQRT.S
// have iterated in E1. Fed one observation per cycle; knows nothing of the design.
//
// Rules: an operation leaves E1 at the end of a cycle with in_valid, in_ready, !stall, !kill
// and !kill_e1; without a stall W takes E2 and E2 takes the operation leaving E1 (or nothing);
// stall holds all three stages, the iteration count of FDIV.S/FSQRT.S included; kill empties
// E1, E2 and W (the operation in W that cycle is discarded); kill_e1 empties E1 only; reset
// empties everything. FDIV.S/FSQRT.S hold E1 for DivSqrtE1Cycles cycles: in_ready is low for
// the first DivSqrtE1Cycles - 1 of them. Every other operation has in_ready high. A result is
// delivered in a cycle where W is occupied and neither stall nor kill is high.
class od_fpu_tb_pipe;
  int          e2_tag;       // vector in E2, -1 when empty
  int          w_tag;        // vector in W, -1 when empty
  int unsigned e1_cycles;    // cycles the operation in E1 has spent there (not stalled)
  bit          iterate_in_stall;  // FDIV.S/FSQRT.S iterate on under stall (the specification)

  function new();
    clear();
    iterate_in_stall = 1'b1;
  endfunction

  function void clear();
    e2_tag    = -1;
    w_tag     = -1;
    e1_cycles = 0;
  endfunction

  // Expected in_ready for an operation (iterative or not) in E1 this cycle.
  function bit exp_ready(bit iterative);
    if (!iterative) return 1'b1;
    return e1_cycles >= DivSqrtE1Cycles - 1;
  endfunction

  // Vector delivered by W in this cycle, or -1.
  function int delivered(od_fpu_tb_obs o);
    if (!o.rst_n || o.stall || o.kill) return -1;
    return w_tag;
  endfunction

  // Vectors squashed in this cycle, oldest first (W, E2, then the one in E1).
  function void squashed(od_fpu_tb_obs o, ref int tags[$]);
    tags.delete();
    if (!o.rst_n || o.kill) begin
      if (w_tag >= 0) tags.push_back(w_tag);
      if (e2_tag >= 0) tags.push_back(e2_tag);
      if (o.rst_n && o.in_valid) tags.push_back(int'(o.tag));
    end else if (o.kill_e1 && o.in_valid) begin
      tags.push_back(int'(o.tag));
    end
  endfunction

  // Advances the model by the cycle observed in o (in_ready as the design drove it, so that
  // the model follows the handshake that really took place; the scoreboard checks in_ready
  // against exp_ready separately).
  function void step(od_fpu_tb_obs o);
    bit leave;
    if (!o.rst_n || o.kill) begin
      clear();
      return;
    end
    leave = o.in_valid && o.in_ready && !o.stall && !o.kill_e1;
    if (o.stall) begin
      if (o.kill_e1 || !o.in_valid) e1_cycles = 0;
      else if (iterate_in_stall && e1_cycles < DivSqrtE1Cycles - 1) e1_cycles++;
      return;
    end
    w_tag  = e2_tag;
    e2_tag = leave ? int'(o.tag) : -1;
    if (leave || o.kill_e1 || !o.in_valid) e1_cycles = 0;
    else e1_cycles++;
  endfunction
endclass
