// od_fpu_tb_pipe: the FPU's pipeline timing as the interface specification states it (the
// od_fpu header): which vector sits in E2 and in W, and for how many cycles FDIV.S/FSQRT.S
// have iterated in E1. Fed one observation per cycle; knows nothing of the design.
//
// Rules: an operation leaves E1 at the end of a cycle with in_valid, in_ready, !stall, !kill
// and !kill_e1; without a stall W takes E2 and E2 takes the operation leaving E1 (or nothing);
// stall holds all three stages, the iteration count of FDIV.S/FSQRT.S included; kill empties
// E1, E2 and W (the operation in W that cycle is discarded); kill_e1 empties E1 only; reset
// empties everything. Every operation but FDIV.S/FSQRT.S has in_ready high. FDIV.S/FSQRT.S
// follow the divide cancel and replay rule of the timing chapter: the unit keeps a squashed
// operation (iterating, or done and not in E2 or W) with its tag (FSQRT.S or not, a, b) until
// the next set-up or the retirement of an FDIV.S/FSQRT.S; an operation finding the unit idle
// sets up in its first E1 cycle (in_ready high DivSqrtE1Cycles - 1 cycles later); one finding
// a squashed operation compares the tag first: a match takes it (in_ready high once it is
// done, one cycle after the compare at the earliest), a miss sets up one cycle later. A result
// is delivered in a cycle where W is occupied and neither stall nor kill is high.
class od_fpu_tb_pipe;
  int          e2_tag;       // vector in E2, -1 when empty
  int          w_tag;        // vector in W, -1 when empty
  int unsigned e1_cycles;    // cycles the operation in E1 has spent there (not stalled)
  bit          iterate_in_stall;  // FDIV.S/FSQRT.S iterate on under stall (the specification)
  // the divide and square-root unit
  typedef enum int {
    UnitIdle,
    UnitIter,
    UnitDone
  } unit_state_e;
  unit_state_e u_state;
  int unsigned u_left;       // iteration cycles left before the hand-over state
  bit          u_attached;   // the operation in E1 owns the unit
  bit          u_cmp;        // a tag compare was made in the last cycle
  bit          u_match;      // ... and it matched
  bit [1:0]    u_fly;        // the handed-over operation is in E2 ([0]) or W ([1])
  bit          u_sqrt;       // tag
  logic [31:0] u_a;
  logic [31:0] u_b;

  function new();
    clear();
    clear_unit();
    u_sqrt = 1'b0;
    u_a = '0;
    u_b = '0;
    iterate_in_stall = 1'b1;
  endfunction

  function void clear();
    e2_tag    = -1;
    w_tag     = -1;
    e1_cycles = 0;
  endfunction

  function void clear_unit();
    u_state    = UnitIdle;
    u_left     = 0;
    u_attached = 1'b0;
    u_cmp      = 1'b0;
    u_match    = 1'b0;
    u_fly      = '0;
  endfunction

  // Expected in_ready for an operation (iterative or not) in E1 this cycle.
  function bit exp_ready(bit iterative);
    if (!iterative) return 1'b1;
    return u_attached && !(u_cmp && !u_match) && u_state == UnitDone;
  endfunction

  // The unit's next state after the cycle observed in o.
  function void step_unit(od_fpu_tb_obs o);
    bit valid;
    bit kill;
    bit squashed;
    bit miss;
    bit accept;
    bit leave;
    if (!o.rst_n) begin
      clear_unit();
      return;
    end
    valid    = o.in_valid && (o.op inside {FPU_DIV, FPU_SQRT});
    kill     = o.kill || o.kill_e1;
    squashed = u_state == UnitIter || (u_state == UnitDone && u_fly == '0);
    miss     = u_cmp && !u_match;
    accept   = valid && !u_attached && !kill;
    leave    = valid && o.in_ready && !o.stall && !kill;
    // iteration
    if (u_state == UnitIter) begin
      u_left--;
      if (u_left == 0) u_state = UnitDone;
    end else if (u_state == UnitDone && o.divsqrt_retire) begin
      u_state = UnitIdle;
    end
    if ((accept && !squashed) || (miss && !kill)) begin
      u_state = UnitIter;
      u_left  = DivSqrtE1Cycles - 2;  // set-up now, iterations next, done after them
    end else if (miss) begin
      u_state = UnitIdle;
    end
    // compare and tag
    u_cmp = accept && squashed;
    if (accept) begin
      u_match = (o.op == FPU_SQRT) == u_sqrt && o.a == u_a && o.b == u_b;
      u_sqrt  = o.op == FPU_SQRT;
      u_a     = o.a;
      u_b     = o.b;
    end
    if (accept) u_attached = 1'b1;
    else if (leave || kill) u_attached = 1'b0;
    u_fly = {u_fly[0], leave};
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
    step_unit(o);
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
