// od_fpu_tb_env: the FPU unit test: vector source, driver, monitor and scoreboard, run cycle
// by cycle.
//
// Each cycle: at the falling edge of the clock the driver applies the inputs; SampleDelayPs
// later (a quarter period) the monitor samples inputs and outputs, the scoreboard checks them
// and the driver follows what happened. The run starts in reset (random initial state from
// the simulator), applies every vector of +vectors=FILE, resets under traffic after
// +reset_at=C cycles (default 20000) and at random, and ends when every vector was delivered.
// It ends with the line "fpu: N vectors checked, M mismatches" and fails on a mismatch, on
// fewer than +min_vectors=N vectors checked (default 48000, 2000 for each of the 24
// operations) or fewer than the file holds, on a pipeline event or an operation and rounding
// mode never reached, and on the cycle limit (60 cycles per vector).
// The timing model follows the unit's specification: an iterating FDIV.S/FSQRT.S keeps
// iterating under stall_i and only its hand-over waits (+iterate_in_stall=0 instead holds the
// iteration like every other stage, a reading the specification excludes).
class od_fpu_tb_env;
  virtual od_fpu_tb_if vif;
  od_fpu_tb_source     src;
  od_fpu_tb_driver     drv;
  od_fpu_tb_monitor    mon;
  od_fpu_tb_scoreboard sb;

  function new(virtual od_fpu_tb_if vif_i);
    vif = vif_i;
    src = new();
  endfunction

  task run();
    string           path;
    longint unsigned cycle = 0;
    int unsigned     min_vectors;
    longint unsigned reset_at;
    longint unsigned max_cycles;
    int unsigned     iterate_in_stall;
    int              loaded;
    bit              timeout = 1'b0;
    bit              complete;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("fpu: ERROR: no +vectors=FILE given");
      $display("fpu: 0 vectors checked, 0 mismatches");
      $fatal(1, "od_fpu_tb: FAIL");
    end
    if (!$value$plusargs("min_vectors=%d", min_vectors)) min_vectors = 48_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 20_000;
    if (!$value$plusargs("iterate_in_stall=%d", iterate_in_stall)) iterate_in_stall = 1;
    loaded = src.load(path);
    if (loaded < 0) begin
      $display("fpu: 0 vectors checked, 0 mismatches");
      $fatal(1, "od_fpu_tb: FAIL");
    end
    $display("fpu: %0d vectors from %s", loaded, path);
    drv = new(vif, src);
    mon = new(vif);
    sb  = new(src);
    drv.pipe.iterate_in_stall = iterate_in_stall != 0;
    sb.pipe.iterate_in_stall  = iterate_in_stall != 0;
    max_cycles = 60 * longint'(loaded) + 10_000;

    forever begin
      od_fpu_tb_obs o;
      @(negedge vif.clk_i);
      if (cycle == reset_at || (cycle > 1000 && $urandom_range(19_999, 0) == 0)) begin
        drv.reset_req = 1'b1;
      end
      drv.drive();
      #(SampleDelayPs);
      o = mon.sample(cycle);
      sb.check(o);
      drv.update(o);
      cycle++;
      if (drv.idle()) break;
      if (cycle >= max_cycles) begin
        timeout = 1'b1;
        break;
      end
    end
    // a few idle cycles: nothing may come out after the last delivery
    repeat (40) begin
      od_fpu_tb_obs o;
      @(negedge vif.clk_i);
      drv.drive();
      #(SampleDelayPs);
      o = mon.sample(cycle);
      sb.check(o);
      drv.update(o);
      cycle++;
    end

    $display("fpu: %0d cycles, %0d replays, %0d resets", cycle, drv.replays, drv.resets);
    $display("fpu: profiles streaming %0d light %0d heavy %0d kill %0d", drv.profiles[0],
             drv.profiles[1], drv.profiles[2], drv.profiles[3]);
    complete = sb.report();
    if (timeout) $display("fpu: FAIL: cycle limit %0d reached", max_cycles);
    if (sb.checked < min_vectors) begin
      $display("fpu: FAIL: fewer than %0d vectors checked", min_vectors);
    end
    if (sb.checked != src.size()) begin
      $display("fpu: FAIL: %0d of %0d vectors checked", sb.checked, src.size());
    end
    if (!complete) $display("fpu: FAIL: an operation, rounding mode or pipeline event not reached");
    $display("fpu: %0d vectors checked, %0d mismatches", sb.checked, sb.mismatches);
    if (timeout || sb.mismatches != 0 || sb.checked < min_vectors || sb.checked != src.size() ||
        !complete) begin
      $fatal(1, "od_fpu_tb: FAIL");
    end
    $finish;
  endtask
endclass
