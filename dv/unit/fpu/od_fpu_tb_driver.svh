// od_fpu_tb_driver: applies the vectors to the FPU as the core would, obeying the interface:
// an operation stays in E1 (in_valid high, same operation and operands) until it leaves with
// in_ready high and no stall or kill; between operations in_valid may drop for a random gap,
// with random values on the operation and operand inputs. stall_i, kill_i and kill_e1_i are
// random (kill_e1_i never with stall_i). Every vector squashed by kill_i, kill_e1_i or reset
// is presented again from scratch, in program order before any younger vector. The rates come
// from traffic profiles that change every 50 to 500 cycles: streaming (back to back, no stall
// or kill), light, heavy stalls, and kills. A vector squashed MaxKills times is protected
// from further kills so that every vector completes.
class od_fpu_tb_driver;
  localparam int unsigned NumProfiles = 4;
  localparam int unsigned MaxKills = 4;
  localparam int unsigned ResetCycles = 3;

  virtual od_fpu_tb_if vif;
  od_fpu_tb_source     src;
  od_fpu_tb_pipe       pipe;      // where the driven vectors are, from the specification

  int                  pending[$];  // vectors still to present, oldest first
  int                  cur;         // vector presented in E1 this cycle, -1 when none
  int unsigned         delivered;   // vectors delivered by W
  int unsigned         reset_left;  // cycles of reset still to apply
  bit                  reset_req;   // apply a reset from the next cycle
  int unsigned         profile;
  int unsigned         profile_left;
  // rates of the current profile, per mille
  int unsigned         gap_rate;
  int unsigned         stall_rate;
  int unsigned         kill_rate;
  int unsigned         kill_e1_rate;
  // statistics
  int unsigned         profiles[NumProfiles];
  int unsigned         replays;
  int unsigned         resets;

  function new(virtual od_fpu_tb_if vif_i, od_fpu_tb_source src_i);
    vif  = vif_i;
    src  = src_i;
    pipe = new();
    cur  = -1;
    for (int unsigned i = 0; i < src.size(); i++) pending.push_back(int'(i));
    delivered    = 0;
    reset_left   = ResetCycles;
    reset_req    = 1'b0;
    profile_left = 0;
    replays      = 0;
    resets       = 0;
    foreach (profiles[i]) profiles[i] = 0;
  endfunction

  function bit idle();
    return delivered == src.size();
  endfunction

  function int unsigned rand_below(int unsigned n);
    return $urandom_range(n - 1, 0);
  endfunction

  function bit chance(int unsigned per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  function void next_profile();
    profile      = rand_below(NumProfiles);
    profile_left = 50 + rand_below(451);
    profiles[profile]++;
    case (profile)
      0: begin  // streaming: one operation per cycle
        gap_rate = 0;
        stall_rate = 0;
        kill_rate = 0;
        kill_e1_rate = 0;
      end
      1: begin  // light
        gap_rate = 150;
        stall_rate = 50;
        kill_rate = 5;
        kill_e1_rate = 10;
      end
      2: begin  // heavy stalls
        gap_rate = 300;
        stall_rate = 350;
        kill_rate = 10;
        kill_e1_rate = 20;
      end
      default: begin  // kills
        gap_rate = 100;
        stall_rate = 100;
        kill_rate = 40;
        kill_e1_rate = 40;
      end
    endcase
  endfunction

  // A vector in flight that has been squashed MaxKills times may not be squashed again.
  function bit protected_tag(int tag);
    return tag >= 0 && src.get(tag).kills >= MaxKills;
  endfunction

  function void drive_idle_inputs();
    vif.in_valid = 1'b0;
    vif.op       = od_fpu_op_e'(rand_below(int'(FPU_CLASS) + 1));
    vif.rm       = 3'($urandom());
    vif.a        = $urandom();
    vif.b        = $urandom();
    vif.c        = $urandom();
    vif.tag      = '0;
  endfunction

  // Applies the inputs of this cycle (called at the falling edge).
  function void drive();
    bit in_e1_protected;
    if (reset_req) begin
      reset_req  = 1'b0;
      reset_left = ResetCycles;
      resets++;
    end
    if (reset_left > 0) begin
      reset_left--;
      vif.rst_n   = 1'b0;
      vif.stall   = 1'b0;
      vif.kill    = 1'b0;
      vif.kill_e1 = 1'b0;
      vif.divsqrt_retire = 1'b0;
      drive_idle_inputs();
      return;
    end
    vif.rst_n = 1'b1;
    if (profile_left == 0) next_profile();
    profile_left--;

    if (cur < 0 && pending.size() > 0 && !chance(gap_rate)) cur = pending.pop_front();
    if (cur >= 0) begin
      od_fpu_tb_vector v = src.get(cur);
      vif.in_valid = 1'b1;
      vif.op       = v.op;
      vif.rm       = v.rm;
      vif.a        = v.a;
      vif.b        = v.b;
      vif.c        = v.c;
      vif.tag      = 32'(cur);
    end else begin
      drive_idle_inputs();
    end

    in_e1_protected = protected_tag(cur);
    vif.stall   = chance(stall_rate);
    vif.kill    = !in_e1_protected && !protected_tag(pipe.e2_tag) &&
                  !protected_tag(pipe.w_tag) && chance(kill_rate);
    vif.kill_e1 = !vif.stall && !vif.kill && !in_e1_protected && chance(kill_e1_rate);
    // W delivers an FDIV.S or FSQRT.S in this cycle: it retires, as the core's W would.
    vif.divsqrt_retire = pipe.w_tag >= 0 && src.get(pipe.w_tag).iterative() && !vif.stall &&
                         !vif.kill;
  endfunction

  // Follows the cycle the monitor observed: deliveries, squashes (queued again in program
  // order) and the operation leaving E1.
  function void update(od_fpu_tb_obs o);
    int squashed[$];
    if (pipe.delivered(o) >= 0) delivered++;
    pipe.squashed(o, squashed);
    if (!o.rst_n && cur >= 0) squashed.push_back(cur);  // in_valid is low in reset
    for (int i = squashed.size() - 1; i >= 0; i--) begin
      od_fpu_tb_vector v = src.get(squashed[i]);
      v.kills++;
      pending.push_front(squashed[i]);
      replays++;
    end
    if (!o.rst_n || o.kill || o.kill_e1) cur = -1;
    else if (o.in_valid && o.in_ready && !o.stall) cur = -1;
    pipe.step(o);
  endfunction
endclass
