// od_irq_device: a device model on two interrupt pins, for a program that defines the symbols
// irq_dev_cfg (words: edge source, level source, re-raise delay in cycles, re-raise count),
// irq_dev_go and irq_dev_clr. A retired store of the program to irq_dev_go reads the four
// words (as the program has written them) and raises both pins in one cycle (the edge
// source's pin as a pulse of 2 cycles, the level source's pin held). A retired store to
// irq_dev_clr is the device's clear, as a handler's write to its status register: the level
// pin falls in the next cycle and, while re-raises are left, rises again the re-raise delay
// later (a device with new data right after each clear); once they are used up the pin stays
// low after a clear. The pins are driven through the interrupt agent's clocking block.
class od_irq_device;
  virtual od_rvfi_if vif;
  od_irq_agent irq;
  int unsigned cfg_addr;
  int unsigned go_addr;
  int unsigned clr_addr;
  int unsigned edge_src;
  int unsigned level_src;
  int unsigned delay;
  int unsigned reraises;

  function new(virtual od_rvfi_if vif, od_irq_agent irq);
    this.vif = vif;
    this.irq = irq;
    go_addr = 0;
    clr_addr = 0;
    cfg_addr = 0;
    if (od_model_elf_symbol("irq_dev_cfg", cfg_addr) == 0) return;
    if (od_model_elf_symbol("irq_dev_go", go_addr) == 0) go_addr = 0;
    if (od_model_elf_symbol("irq_dev_clr", clr_addr) == 0) clr_addr = 0;
    if (go_addr == 0 || clr_addr == 0) begin
      $fatal(1, "od_irq_device: irq_dev_cfg without irq_dev_go and irq_dev_clr");
    end
  endfunction

  // The configuration as the program has written it before its store to irq_dev_go.
  function void read_cfg();
    edge_src = od_model_read_mem(cfg_addr);
    level_src = od_model_read_mem(cfg_addr + 4);
    delay = od_model_read_mem(cfg_addr + 8);
    reraises = od_model_read_mem(cfg_addr + 12);
    if (edge_src >= 64 || level_src >= 64 || delay == 0) begin
      $fatal(1, "od_irq_device: irq_dev_cfg %0d %0d %0d: bad source or delay", edge_src, level_src,
             delay);
    end
  endfunction

  function bit enabled();
    return go_addr != 0;
  endfunction

  task raise_both();
    irq.irq_q[edge_src] = 1'b1;
    irq.irq_q[level_src] = 1'b1;
    irq.drive();
    @(vif.cb);
    irq.irq_q[edge_src] = 1'b0;
    irq.drive();
  endtask

  task clear_level();
    irq.set_level(level_src, 1'b0);
    if (reraises == 0) return;
    reraises--;
    repeat (delay - 1) @(vif.cb);
    irq.set_level(level_src, 1'b1);
  endtask

  task run();
    od_pkg::od_rvfi_t r;
    forever begin
      @(vif.cb);
      if (vif.cb.rst_ni !== 1'b1) continue;
      for (int s = 0; s < od_pkg::NUM_SLOTS; s++) begin
        r = vif.cb.rvfi[s];
        if (r.valid !== 1'b1 || r.trap || r.mem_wmask == 0) continue;
        if ((r.mem_addr & ~32'h3) == go_addr) begin
          read_cfg();
          fork
            raise_both();
          join_none
        end
        if ((r.mem_addr & ~32'h3) == clr_addr) begin
          fork
            clear_level();
          join_none
        end
      end
    end
  endtask
endclass
