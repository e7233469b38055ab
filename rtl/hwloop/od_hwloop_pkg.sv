// od_hwloop_pkg: loop-register types and the loop-end step of the hardware-loop unit.
//
// The same step is evaluated at three points of the pipeline so that they agree by
// construction: in F1 on the speculative counts of the front end (per fetch line), in E1 on
// the E1-stage copy (per instruction, to resolve the back edge like a branch) and at W on the
// architectural loop registers (per committed instruction); E1 and W use it on run records
// with registered count flags, so that no decision waits for a decrement. No logic of its
// own; no latency.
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

  // ------------------------------------------------------------------------------------------
  // The same step on a run record, for the back end's E1 and W copies: a decision never waits
  // for a decrement. base is the count at the start of the cycle (or the value an LP.SETUP or
  // a CSR write gave it during the cycle), ndec the decrements since, eq0..eq2 the registered
  // or precomputed flags base == 0, 1, 2. At most two steps per loop and cycle.
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:1] start;
    logic [31:1] last;
    logic [31:0] base;
    logic [1:0]  ndec;
    logic        eq0;
    logic        eq1;
    logic        eq2;
  } od_lp_run_t;

  typedef od_lp_run_t [NUM_HWLOOPS-1:0] od_lp_runs_t;

  // Count flags of one loop: count == 0, 1, 2.
  typedef logic [2:0] od_lp_flags_t;
  typedef od_lp_flags_t [NUM_HWLOOPS-1:0] od_lp_flagset_t;

  function automatic od_lp_flags_t od_lp_flags(input logic [31:0] count);
    return {count == 32'd2, count == 32'd1, count == 32'd0};
  endfunction

  // Run records at the start of a cycle, from the registers and their registered flags.
  function automatic od_lp_runs_t od_lp_run_init(input od_lp_set_t lp, input od_lp_flagset_t f);
    od_lp_runs_t r;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      r[i].start = lp[i].start;
      r[i].last  = lp[i].last;
      r[i].base  = lp[i].count;
      r[i].ndec  = 2'd0;
      r[i].eq0   = f[i][0];
      r[i].eq1   = f[i][1];
      r[i].eq2   = f[i][2];
    end
    return r;
  endfunction

  // A write of the whole loop (LP.SETUP, an interrupt return): flags from the written count.
  function automatic od_lp_run_t od_lp_run_load(input od_lp_regs_t lp);
    od_lp_run_t   r;
    od_lp_flags_t f;
    f       = od_lp_flags(lp.count);
    r.start = lp.start;
    r.last  = lp.last;
    r.base  = lp.count;
    r.ndec  = 2'd0;
    r.eq0   = f[0];
    r.eq1   = f[1];
    r.eq2   = f[2];
    return r;
  endfunction

  typedef struct packed {
    od_lp_runs_t run;     // records after the instruction
    logic        hit;
    logic        back;
    logic [31:1] target;
  } od_lp_run_step_t;

  // od_lp_step on run records: the count before the instruction is base - ndec, so it is
  // active when base != ndec and has iterations left when base != ndec + 1.
  function automatic od_lp_run_step_t od_lp_run_step(input od_lp_runs_t r, input logic [31:1] pc);
    od_lp_run_step_t st;
    logic            done;
    logic            active;
    logic            more;
    st.run    = r;
    st.hit    = 1'b0;
    st.back   = 1'b0;
    st.target = '0;
    done      = 1'b0;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      active = (r[i].ndec == 2'd0) ? !r[i].eq0 : ((r[i].ndec == 2'd1) ? !r[i].eq1 : !r[i].eq2);
      more   = (r[i].ndec == 2'd0) ? !r[i].eq1 : !r[i].eq2;
      if (!done && active && (r[i].last == pc)) begin
        st.hit        = 1'b1;
        st.run[i].ndec = r[i].ndec + 2'd1;
        if (more) begin
          st.back   = 1'b1;
          st.target = r[i].start;
          done      = 1'b1;
        end
      end
    end
    return st;
  endfunction

  // Loop registers at the end of the cycle (the one subtract of the cycle) and their flags.
  function automatic od_lp_set_t od_lp_run_regs(input od_lp_runs_t r);
    od_lp_set_t lp;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      lp[i].start = r[i].start;
      lp[i].last  = r[i].last;
      lp[i].count = r[i].base - 32'(r[i].ndec);
    end
    return lp;
  endfunction

  function automatic od_lp_flagset_t od_lp_run_flags(input od_lp_runs_t r);
    od_lp_flagset_t f;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      f[i] = {
        r[i].base == (32'(r[i].ndec) + 32'd2),
        r[i].base == (32'(r[i].ndec) + 32'd1),
        r[i].base == 32'(r[i].ndec)
      };
    end
    return f;
  endfunction

  // Flags of a whole loop set (a load from W or the shadow stack).
  function automatic od_lp_flagset_t od_lp_set_flags(input od_lp_set_t lp);
    od_lp_flagset_t f;
    for (int unsigned i = 0; i < NUM_HWLOOPS; i++) begin
      f[i] = od_lp_flags(lp[i].count);
    end
    return f;
  endfunction

  // Compare of (a + b) mod 2^32 with c, {le, ge}, with no carry chain in series: d = c - a - b
  // from a carry-save row and one adder, and beside it the carry out of a + b (the wrap).
  function automatic logic [1:0] od_sum_cmp(input logic [31:0] a, input logic [31:0] b,
                                            input logic [31:0] c);
    logic [33:0] x;
    logic [33:0] y;
    logic [33:0] z;
    logic [33:0] d;
    logic [32:0] ab;
    logic        le;
    logic        ge;
    x  = {2'b11, ~a};
    y  = {2'b11, ~b};
    z  = {2'b00, c};
    d  = (x ^ y ^ z) + (((x & y) | (x & z) | (y & z)) << 1) + 34'd2;
    ab = {1'b0, a} + {1'b0, b};
    // without the wrap: le is d >= 0, ge is d <= 0; with it, both move by 2^32
    if (ab[32]) begin
      le = !d[33] || d[32];
      ge = (d[33] && !d[32]) || (d == 34'h3_0000_0000);
    end else begin
      le = !d[33];
      ge = d[33] || (d == '0);
    end
    return {le, ge};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
