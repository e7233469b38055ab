// od_mac_tb_env: the MAC unit test: generator, driver, monitor, scoreboard and coverage, run
// cycle by cycle.
//
// Each cycle: at the falling edge of the clock the driver applies the inputs; SampleDelayPs
// later (a quarter period) the monitor samples the outputs and the scoreboard checks them.
// The run starts in reset (random initial state from the simulator), restores random
// accumulator values, runs random stimulus until +ops=N operations (default 100000) are checked,
// with resets under traffic at random and one forced after +reset_at=C cycles (default
// 3000), then drains the pipeline. It ends with the line "mac: N ops checked, M mismatches"
// and fails on a mismatch, on an operation kind never checked, on fewer than +min_ops=N
// checked operations (default 1000) or on the cycle limit (50 cycles per operation).
class od_mac_tb_env;
  virtual od_mac_tb_if  vif;
  od_mac_tb_gen         gen;
  od_mac_tb_coverage    cov;
  od_mac_tb_driver      drv;
  od_mac_tb_monitor     mon;
  od_mac_tb_scoreboard  sb;

  function new(virtual od_mac_tb_if vif_i);
    vif            = vif_i;
    gen            = new();
    cov            = new();
    drv            = new(vif, gen, cov);
    mon            = new(vif);
    sb             = new(cov);
  endfunction

  task run();
    longint unsigned cycle = 0;
    longint unsigned target_ops;
    longint unsigned min_ops;
    longint unsigned reset_at;
    longint unsigned max_cycles;
    bit              timeout = 1'b0;
    if (!$value$plusargs("ops=%d", target_ops)) target_ops = 100_000;
    if (!$value$plusargs("min_ops=%d", min_ops)) min_ops = 1_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 3_000;
    max_cycles = 50 * target_ops + 10_000;
    // reset is low from time 0; the first rising edge applies it whatever the initial value
    // of the signals, and the first cycle checked follows that edge
    @(posedge vif.clk_i);

    forever begin
      od_mac_tb_ctrl c;
      od_mac_tb_obs  o;
      @(negedge vif.clk_i);
      if (cycle == reset_at) drv.reset_req = 1'b1;
      if (sb.checked >= target_ops) drv.drain();
      c = drv.drive(cycle);
      #(SampleDelayPs);
      o = mon.sample(cycle);
      sb.check(c, o);
      cycle++;
      if (sb.checked >= target_ops && drv.idle()) break;
      if (cycle >= max_cycles) begin
        timeout = 1'b1;
        break;
      end
    end

    $display("mac: %0d cycles, %0d operations issued, bursts random %0d chain %0d guard %0d",
             cycle, drv.issued, gen.bursts[B_RANDOM], gen.bursts[B_CHAIN], gen.bursts[B_GUARD]);
    $display("mac: bursts ext-after-mac %0d ext-sweep %0d acc-ops %0d spec %0d q31 %0d",
             gen.bursts[B_EXT_AFTER_MAC], gen.bursts[B_EXT_SWEEP], gen.bursts[B_ACC_OPS],
             gen.bursts[B_SPEC], gen.bursts[B_Q31]);
    $display("mac: profiles no-stall %0d light %0d heavy %0d e2-stall %0d", drv.profiles[0],
             drv.profiles[1], drv.profiles[2], drv.profiles[3]);
    sb.report();
    cov.report();
    if (timeout) $display("mac: FAIL: cycle limit %0d reached", max_cycles);
    if (sb.checked < min_ops) $display("mac: FAIL: fewer than %0d operations checked", min_ops);
    $display("mac: %0d ops checked, %0d mismatches", sb.checked, sb.mismatches);
    if (timeout || sb.mismatches != 0 || sb.checked < min_ops) $fatal(1, "od_mac_tb: FAIL");
    $finish;
  endtask
endclass
