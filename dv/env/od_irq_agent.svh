// od_irq_agent: drives od_top's interrupt inputs: levels (set, clear) and edges (a pulse of
// a given number of clk_i cycles). Idle by default: every source low.
class od_irq_agent;
  virtual od_irq_if vif;
  logic [63:0] irq_q;

  function new(virtual od_irq_if vif);
    this.vif = vif;
    irq_q = '0;
  endfunction

  task drive();
    @(vif.cb);
    vif.cb.irq <= irq_q;
  endtask

  task reset();
    irq_q = '0;
    drive();
  endtask

  task set_level(int unsigned source, bit level);
    irq_q[source] = level;
    drive();
  endtask

  task pulse(int unsigned source, int unsigned cycles);
    irq_q[source] = 1'b1;
    drive();
    repeat (cycles - 1) @(vif.cb);
    irq_q[source] = 1'b0;
    drive();
  endtask

  // Random schedule on fixed seeds: events events, each after a gap of 20..299 cycles, on a
  // source drawn from edge_mask | level_mask: an edge source gets a pulse of 1..3 cycles, a
  // level source is held high for 5..154 cycles (its handler re-enters while it is high).
  task run_random(int unsigned seed, logic [31:0] edge_mask, logic [31:0] level_mask,
                  int unsigned events);
    int unsigned state;
    int unsigned src;
    logic [31:0] mask;
    mask = edge_mask | level_mask;
    if (mask == '0) return;
    state = (seed == 0) ? 1 : seed;
    for (int unsigned e = 0; e < events; e++) begin
      state = next_rand(state);
      repeat (20 + (state % 280)) @(vif.cb);
      do begin
        state = next_rand(state);
        src = state % 32;
      end while (!mask[src]);
      state = next_rand(state);
      if (edge_mask[src]) begin
        pulse(src, 1 + (state % 3));
      end else begin
        set_level(src, 1'b1);
        repeat (5 + (state % 150)) @(vif.cb);
        set_level(src, 1'b0);
      end
    end
  endtask

  // Periodic pulses: count pulses of 2 cycles on source, one every period cycles, the first
  // after start cycles.
  task run_periodic(int unsigned source, int unsigned start, int unsigned period,
                    int unsigned count);
    repeat (start) @(vif.cb);
    for (int unsigned e = 0; e < count; e++) begin
      pulse(source, 2);
      repeat (period - 2) @(vif.cb);
    end
  endtask

  // 32-bit xorshift: the same schedule on every simulator and run.
  static function int unsigned next_rand(int unsigned x);
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction
endclass
