// od_test_program: runs one program to its end with every agent idle: the core executes
// from the TCMs, each retired instruction is checked against the reference model, and the
// program's own checks decide pass or fail through tohost. A program that defines the symbol
// irq_agent_cfg gets a random interrupt schedule (stimulus), one that defines dbg_loop_start,
// dbg_loop_last and dbg_data the debug-unit scenario (od_dbg_sequence), one that defines
// irq_lat_go pin events timed by od_irq_latency_meter, one that defines dbgm_go the debugger
// memory scenario (od_dbg_mem_sequence), one that defines axi_patch_table and axi_patch_at
// its words rewritten through the AXI slave port (od_axi_patch_sequence), one that defines
// irq_periodic_cfg (words: source, first cycle, period, count) periodic pulses from the
// interrupt agent, one that defines irq_dev_cfg the device on two pins of od_irq_device.
// Plusargs:
//   +axi_mem_latency=MIN:MAX   latency of the memory behind the AXI master port (MIN,MAX is
//                              accepted too, outside a tests.list line, which splits at commas)
//   +axi_mem_ready=PCT         ready percentage of that memory (backpressure)
class od_test_program extends od_test_base;
  function new(od_env env, string elf_path, int config_sel);
    super.new(env, elf_path, config_sel);
  endfunction

  virtual function void configure();
    int unsigned lo;
    int unsigned hi;
    int unsigned pct;
    string s;
    if ($value$plusargs("axi_mem_latency=%s", s)) begin
      if ($sscanf(s, "%d:%d", lo, hi) == 2 || $sscanf(s, "%d,%d", lo, hi) == 2) begin
        env.axi_mem.min_latency = lo;
        env.axi_mem.max_latency = hi;
      end else begin
        $fatal(1, "+axi_mem_latency=%s: expected MIN:MAX", s);
      end
    end
    if ($value$plusargs("axi_mem_ready=%d", pct)) env.axi_mem.ready_pct = pct;
  endfunction

  // A program that defines irq_agent_cfg (words: edge-source mask, level-source mask, seed,
  // event count; sources 0..31) gets that random schedule from the interrupt agent.
  virtual task stimulus();
    int unsigned addr;
    int unsigned edge_mask;
    int unsigned level_mask;
    int unsigned seed;
    int unsigned events;
    int unsigned p_src;
    int unsigned p_start;
    int unsigned p_period;
    int unsigned p_count;
    od_dbg_sequence dbg;
    od_irq_latency_meter lat;
    od_dbg_mem_sequence dbgm;
    od_axi_patch_sequence patch;
    od_irq_device dev;
    dev = new(env.mon.vif, env.irq);
    if (dev.enabled()) begin
      fork
        dev.run();
      join_none
    end
    lat = new(env.mon.vif, env.mon.pvif, env.irq, env.sb);
    if (lat.enabled()) begin
      fork
        lat.run();
      join_none
    end
    patch = new(env);
    if (patch.enabled()) begin
      fork
        patch.run();
      join_none
    end
    dbgm = new(env);
    if (dbgm.enabled()) begin
      fork
        dbgm.run();
      join_none
    end
    dbg = new(env);
    if (dbg.enabled()) dbg.run();
    if (od_model_elf_symbol("irq_periodic_cfg", addr) != 0) begin
      // read before the fork: the forked call starts after this task has gone on
      p_src = od_model_read_mem(addr);
      p_start = od_model_read_mem(addr + 4);
      p_period = od_model_read_mem(addr + 8);
      p_count = od_model_read_mem(addr + 12);
      fork
        env.irq.run_periodic(p_src, p_start, p_period, p_count);
      join_none
    end
    if (od_model_elf_symbol("irq_agent_cfg", addr) == 0) return;
    edge_mask = od_model_read_mem(addr);
    level_mask = od_model_read_mem(addr + 4);
    seed = od_model_read_mem(addr + 8);
    events = od_model_read_mem(addr + 12);
    env.irq.run_random(seed, edge_mask, level_mask, events);
  endtask
endclass
