// od_hwloop_pkg: loop-register types and the loop-end step of the hardware-loop unit.
//
// The same step function is evaluated at three points of the pipeline so that they agree by
// construction: in F1 on the speculative counts of the front end (per fetch line), in E1 on
// the E1-stage copy (per instruction, to resolve the back edge like a branch) and at W on the
// architectural loop registers (per committed instruction). No logic of its own; no latency.
package od_hwloop_pkg;

  import od_pkg::NUM_HWLOOPS;

  // One loop: body start, address of the last instruction of the body and iterations left
  // (0 = inactive). Addresses are halfword aligned; bit 0 is not stored.
  typedef struct packed {
    logic [31:1] start;
    logic [31:1] last;
    logic [31:0] count;
  } od_lp_regs_t;

  // Both loops; index 0 is the inner loop, index 1 the outer one.
  typedef od_lp_regs_t [NUM_HWLOOPS-1:0] od_lp_set_t;

  // The functions below take whole structs and addresses of which they read only some fields
  // (bit 0 of an address is always zero).
  /* verilator lint_off UNUSEDSIGNAL */

  // Result of one instruction's loop-end step.
  typedef struct packed {
    logic [NUM_HWLOOPS-1:0][31:0] count;   // counts after the instruction
    logic                         hit;     // the instruction was the last of an active body
    logic                         back;    // another iteration follows: next pc is target
    logic [31:1]                  target;  // start of the loop that takes the back edge
  } od_lp_step_t;

  // Loop-end step of the instruction at pc, in the order of the reference model: loop 0 is
  // checked first; an active loop whose last instruction is at pc decrements; if its count was
  // above one the back edge goes to its start and loop 1 is not checked, otherwise (the loop
  // ends) loop 1 is checked in the same step. Nested loops sharing their last instruction thus
  // exit the inner loop and take the outer back edge in one step.
  function automatic od_lp_step_t od_lp_step(input od_lp_set_t lp, input logic [31:1] pc);
    od_lp_step_t r;
    logic        done;
    done     = 1'b0;
    r.hit    = 1'b0;
    r.back   = 1'b0;
    r.target = '0;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      r.count[i] = lp[i].count;
    end
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      if (!done && (lp[i].count != '0) && (lp[i].last == pc)) begin
        r.hit      = 1'b1;
        r.count[i] = lp[i].count - 32'd1;
        if (lp[i].count != 32'd1) begin
          r.back   = 1'b1;
          r.target = lp[i].start;
          done     = 1'b1;
        end
      end
    end
    return r;
  endfunction

  // The loop registers with the counts of a step.
  function automatic od_lp_set_t od_lp_apply(input od_lp_set_t lp, input od_lp_step_t s);
    od_lp_set_t r;
    r = lp;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      r[i].count = s.count[i];
    end
    return r;
  endfunction

  // LP.SETUP of loop idx at pc with the byte offset of the last instruction and the count:
  // the loop registers it writes.
  function automatic od_lp_set_t od_lp_setup(input od_lp_set_t lp, input logic idx,
                                             input logic [31:0] pc, input logic [31:0] offset,
                                             input logic [31:0] count);
    od_lp_set_t  r;
    logic [31:0] start;
    logic [31:0] last;
    start           = pc + 32'd4;
    last            = pc + offset;
    r               = lp;
    r[idx].start    = start[31:1];
    r[idx].last     = last[31:1];
    r[idx].count    = count;
    return r;
  endfunction

  // Illegal set-up (trap EXC_HWLOOP_SETUP): a count of 0, an end offset below 4 bytes (the
  // body would not follow the LP.SETUP), or loop 0 set up outside the body of an active loop 1.
  function automatic logic od_lp_setup_bad(input od_lp_set_t lp, input logic idx,
                                           input logic [31:0] pc, input logic [31:0] offset,
                                           input logic [31:0] count);
    logic [31:0] start;
    logic [31:0] last;
    logic        in_outer;
    start  = pc + 32'd4;
    last   = pc + offset;
    in_outer = (start >= {lp[1].start, 1'b0}) && (last <= {lp[1].last, 1'b0});
    return (count == '0) || (offset < 32'd4) || (!idx && (lp[1].count != '0) && !in_outer);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
