// od_tb_top: top level of the od_top verification environment.
//
// Generates the core clock (400 MHz, 2.5 ns) and the debug clock (100 MHz), holds both
// resets for ResetCycles core cycles, loads the program (+elf=PATH) into the ITCM and the
// X and Y DTCM RAM models by backdoor while reset is asserted (only words the ELF file
// covers; the rest keeps the simulator's random initial value), then starts the test. The
// test ends at the first retired store to the program's tohost word ((code << 1) | 1: code 0
// passes), at the first scoreboard mismatch, or when the cycle watchdog (+watchdog=N, in
// core cycles after reset) fires. It prints "cycles=N retired=N compared=N", the IPC and
// PASS or FAIL; a failure, or an ELF with bytes outside the TCMs and the AXI memory, ends
// with $fatal so that the simulator exits non-zero.
module od_tb_top #(
  parameter int CfgSel = 0
);

  // Plusargs and configuration: Plusargs: +elf=PATH (required), +watchdog=N, +trace=FILE (commit
  // trace), +load=axi: load through the AXI slave port after reset with fetch_enable_i low (default
  // +load=backdoor; axi with the ASAP7 RAM mapping, which has no backdoor), +load=apb: the debugger
  // halts the core out of reset with fetch disabled, loads and resumes it (od_dbg_loader),
  // +axi_readback: then read every loaded word back through AXI and check SLVERR,
  // +axi_traffic=incr|fixed: self-checking DMA bursts into a free TCM region while the program runs
  // (+axi_traffic_base=HEX, +axi_traffic_bytes=N, +axi_traffic_beats=N, +axi_traffic_bank=B; beats
  // 64 INCR, 16 FIXED), +expect_wrap_conflict: fail unless a slave request met the core at the
  // program's modulo wrap (symbol wrap_ybuf_last) and was granted there in that cycle,
  // +axi_traffic=both: FIXED bursts into a free region of each DTCM (+axi_traffic_xbase=HEX for the
  // X one). The AXI slave agent answers the master port with the memory window AxiMemBase
  // (AxiMemBytes), loaded from the ELF file, and the device window AxiDevBase (AxiDevBytes); every
  // other address answers SLVERR. +axi_counts: at the end, the agent's count of reads and writes of
  // each address in the program's table axi_counts (words: n, then n records address, reads,
  // writes) must match, and so must the totals of the device window. +reset_at=N: reset asserted in
  // the first cycle from N cycles after fetch is enabled on in which both AXI ports have a burst in
  // flight (the core's and the slave-port traffic's), then the program reloaded and run again from
  // the start with the reference model restarted; no AXI response may be lost or duplicated.
  // +expect_reorder (with +axi_mem_ooo): fail unless the AXI memory agent answered at least once
  // out of order. At the end of a passing test bus_error_o must be high exactly when the reference
  // model saw a store answered with an error; +expect_berr_each: and every store the model saw fail
  // must have had its bus-error pulse with its address. A test asks for a reset of one domain
  // (od_env: core_reset_req, dbg_reset_req), at a time in ps it chooses (reset_time_ps). CfgSel
  // selects the configuration: 0 npu-control, 1 sensor-hub.
  import od_pkg::*;
  import od_env_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam od_cfg_t Cfg = (CfgSel == 1) ? OD_CFG_SENSOR_HUB : OD_CFG_NPU_CONTROL;
  localparam int unsigned CoreHalfPeriodPs = 1250;
  localparam int unsigned DebugHalfPeriodPs = 5000;
  localparam int unsigned ResetCycles = 10;
  localparam int unsigned DbgResetCycles = 4;
  localparam longint unsigned WatchdogDefault = 2_000_000;
  localparam logic [31:0] BootAddr = 32'h8000_0000;
  // Memory behind the AXI master port (the reference model's AXI memory).
  localparam logic [31:0] AxiMemBase = 32'h9000_0000;
  localparam int unsigned AxiMemBytes = 64 * 1024;
  // Test device written by the start-up code after tohost: answers OKAY.
  localparam logic [31:0] TestDevBase = 32'h0010_0000;
  localparam int unsigned TestDevBytes = 8;
  // Device window of the AXI memory agent (device attribute, programmer's model).
  localparam logic [31:0] AxiDevBase = 32'hA000_0000;
  localparam int unsigned AxiDevBytes = 4096;
  // Silent windows (reads never answered; device and memory attribute) and the late window
  // (reads answered after AxiLateLatency cycles) of the AXI memory agent, for the data-read
  // timeout (the reference model's kAxiSilent* and kAxiLate* constants).
  localparam logic [31:0] AxiSilentDevBase = 32'hA000_2000;
  localparam logic [31:0] AxiSilentMemBase = 32'h9800_0000;
  localparam int unsigned AxiSilentBytes = 4096;
  localparam logic [31:0] AxiLateBase = 32'hA000_3000;
  localparam int unsigned AxiLateBytes = 4096;
  localparam int unsigned AxiLateLatency = 2000;
  // Records of the program's table axi_counts at most (a larger count is a corrupt table).
  localparam int unsigned AxiCountsMax = 256;

  if (CfgSel != 0 && CfgSel != 1) begin : gen_check_cfg_sel
    $fatal(1, "od_tb_top: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end
  if (Cfg.tcm_banks != 2) begin : gen_check_banks
    $fatal(1, "od_tb_top: the program loader writes two TCM banks");
  end

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic dbg_clk;
  logic dbg_rst_n;
  logic fetch_enable;

  initial begin
    clk = 1'b0;
    forever #(CoreHalfPeriodPs) clk = ~clk;
  end

  initial begin
    dbg_clk = 1'b0;
    forever #(DebugHalfPeriodPs) dbg_clk = ~dbg_clk;
  end

  // ------------------------------------------------------------------------------------------
  // Interfaces and the design
  // ------------------------------------------------------------------------------------------
  od_rvfi_if u_rvfi_if (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );
  od_axi_mst_if u_axi_mst_if (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );
  od_axi_slv_if u_axi_slv_if (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );
  od_apb_if u_apb_if (
    .clk_i  (dbg_clk),
    .rst_ni (dbg_rst_n)
  );
  od_irq_if u_irq_if (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );
  od_core_probe_if u_probe_if (
    .clk_i  (clk),
    .rst_ni (rst_n)
  );

  od_rvfi_t rvfi [NUM_SLOTS];
  logic     core_halted;
  logic     core_sleeping;
  logic     bus_error;

  od_top #(
    .Cfg(Cfg)
  ) u_top (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .dbg_clk_i       (dbg_clk),
    .dbg_rst_ni      (dbg_rst_n),
    .boot_addr_i     (BootAddr),
    .fetch_enable_i  (fetch_enable),
    .axi_mst_req_o   (u_axi_mst_if.req),
    .axi_mst_resp_i  (u_axi_mst_if.resp),
    .axi_slv_req_i   (u_axi_slv_if.req),
    .axi_slv_resp_o  (u_axi_slv_if.resp),
    .apb_req_i       (u_apb_if.req),
    .apb_resp_o      (u_apb_if.resp),
    .irq_i           (u_irq_if.irq[Cfg.irq_sources-1:0]),
    .core_halted_o   (core_halted),
    .core_sleeping_o (core_sleeping),
    .bus_error_o     (bus_error),
    .rvfi_o          (rvfi)
  );

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : gen_rvfi
    assign u_rvfi_if.rvfi[s] = rvfi[s];
  end

  // Protocol checkers on the three ports (dv/assertions), written from the AMBA
  // specifications, independent of the ports' own assertions. The master port's slave (the
  // testbench's AXI memory) may be told never to answer, so its liveness is not checked; the
  // slave port answers within 4096 cycles; a debug transfer completes within 4096 debug
  // cycles.
  od_axi_checker #(
    .req_t       (od_bus_pkg::od_axi_mst_req_t),
    .resp_t      (od_bus_pkg::od_axi_mst_resp_t),
    .MasterLegal (1'b1),
    .MaxIdle     (0)
  ) u_axi_mst_checker (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .req_i  (u_axi_mst_if.req),
    .resp_i (u_axi_mst_if.resp)
  );

  od_axi_checker #(
    .req_t       (od_bus_pkg::od_axi_slv_req_t),
    .resp_t      (od_bus_pkg::od_axi_slv_resp_t),
    .MasterLegal (1'b0),
    .MaxIdle     (4096)
  ) u_axi_slv_checker (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .req_i  (u_axi_slv_if.req),
    .resp_i (u_axi_slv_if.resp)
  );

  od_apb_checker #(
    .req_t   (od_bus_pkg::od_apb_req_t),
    .resp_t  (od_bus_pkg::od_apb_resp_t),
    .MaxWait (4096)
  ) u_apb_checker (
    .clk_i  (dbg_clk),
    .rst_ni (dbg_rst_n),
    .req_i  (u_apb_if.req),
    .resp_i (u_apb_if.resp)
  );

  // Change times of the debug unit's crossing outputs against the receiving domain's clock
  // edges (od_dbg_edge_if), for the checks of resets of one domain.
  od_dbg_edge_if u_dbg_edge_if (
    .clk_i       (clk),
    .rst_core_ni (u_top.rst_core_n),
    .dbg_clk_i   (dbg_clk),
    .rst_dbg_ni  (u_top.rst_dbg_n),
    .ctrl_i      ({
      u_top.dbg_lb_req,
      u_top.dbg_ebreak_halt,
      4'(u_top.dbg_wp_en),
      4'(u_top.dbg_bp_en),
      u_top.dbg_mem_req.we,
      u_top.dbg_mem_req.req,
      u_top.dbg_reg_we,
      u_top.dbg_reg_req,
      u_top.dbg_step_req,
      u_top.dbg_resume_req,
      u_top.dbg_halt_req
    }),
    .apb_req_i   (u_apb_if.req),
    .apb_resp_i  ({u_apb_if.resp.pready, u_apb_if.resp.pslverr})
  );

  // Cycles of design events for the scoreboard's interrupt prediction (od_core_probe_if).
  assign u_probe_if.irq_sync = 64'(u_top.u_irq_ctrl.irq_sync);
  assign u_probe_if.entry = u_top.u_core.u_stage_w.u_commit.u_trap.entry_o;
  assign u_probe_if.halted = core_halted;
  assign u_probe_if.serial_wait = u_top.u_core.serial_active;
  assign u_probe_if.rd_req = u_top.u_irq_ctrl.reg_req_i.req && !u_top.u_irq_ctrl.reg_req_i.we;
  assign u_probe_if.rd_addr = u_top.u_irq_ctrl.reg_req_i.addr;
  assign u_probe_if.mispredict = u_top.u_core.bp_update_o.valid &&
                                 u_top.u_core.bp_update_o.mispredict;
  assign u_probe_if.mispredict_pc = u_top.u_core.bp_update_o.pc;
  assign u_probe_if.lb_fill = u_top.u_align.u_loop_buffer.fill_valid_i;
  assign u_probe_if.bus_err = u_top.bus_err;
  assign u_probe_if.bus_err_addr = u_top.bus_err_addr;
  assign u_probe_if.d_valid = {u_top.u_core.instr_i[1].valid, u_top.u_core.instr_i[0].valid};
  assign u_probe_if.d_pc0 = u_top.u_core.instr_i[0].pc;
  assign u_probe_if.d_pc1 = u_top.u_core.instr_i[1].pc;
  assign u_probe_if.bp_valid = u_top.u_core.bp_update_o.valid;
  assign u_probe_if.bp_taken = u_top.u_core.bp_update_o.taken;
  assign u_probe_if.bp_ret = u_top.u_core.bp_update_o.is_ret;
  assign u_probe_if.sb_count = 3'(u_top.u_core.u_mem_pipe.u_lsu.u_store_buffer.count_q);
  assign u_probe_if.lb_lookup = u_top.u_align.u_loop_buffer.lookup_valid_i;
  assign u_probe_if.lb_hit = u_top.u_align.u_loop_buffer.lookup_hit_o;
  assign u_probe_if.lb_lock = u_top.u_align.u_loop_buffer.lock_on_fill_i;
  assign u_probe_if.mst_ar = u_axi_mst_if.req.ar_valid && u_axi_mst_if.resp.ar_ready;
  assign u_probe_if.mst_aw = u_axi_mst_if.req.aw_valid && u_axi_mst_if.resp.aw_ready;
  assign u_probe_if.slv_aw = u_axi_slv_if.req.aw_valid && u_axi_slv_if.resp.aw_ready;
  assign u_probe_if.slv_ar = u_axi_slv_if.req.ar_valid && u_axi_slv_if.resp.ar_ready;
  assign u_probe_if.slv_burst = u_axi_slv_if.req.aw_valid ? u_axi_slv_if.req.aw.burst :
                                                            u_axi_slv_if.req.ar.burst;
  assign u_probe_if.slv_len = u_axi_slv_if.req.aw_valid ? u_axi_slv_if.req.aw.len :
                                                          u_axi_slv_if.req.ar.len;
  assign u_probe_if.slv_err = (u_axi_slv_if.resp.b_valid && u_axi_slv_if.resp.b.resp[1]) ||
                              (u_axi_slv_if.resp.r_valid && u_axi_slv_if.resp.r.resp[1]);

  // The specification leaves the integer and FP registers and the TCM content undefined after
  // reset; the design starts from the simulator's random initial state. The reference model
  // takes those values (memory: every 32-bit word the ELF file does not cover), so that any
  // legal program (one that saves a register it never wrote, or reads memory it never wrote)
  // passes.
  // With the ASAP7 macro mapping (OD_TECH_ASAP7) the RAM contents sit in the macro models and
  // the program is loaded through the AXI slave: the model keeps zero for the words the ELF
  // file does not cover, so those runs must not read memory they never wrote.
`ifndef OD_TECH_ASAP7
  task automatic copy_tcm_words(input logic [31:0] base, input int unsigned words, input int t);
    logic [63:0] data;
    int unsigned v;
    for (int unsigned w = 0; w < words; w++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        case (t)
          0: data = (b == 0) ? u_top.u_itcm.gen_bank[0].u_ram.mem_q[w] :
                               u_top.u_itcm.gen_bank[1].u_ram.mem_q[w];
          1: data = (b == 0) ? u_top.u_xdtcm.gen_bank[0].u_ram.mem_q[w] :
                               u_top.u_xdtcm.gen_bank[1].u_ram.mem_q[w];
          default: data = (b == 0) ? u_top.u_ydtcm.gen_bank[0].u_ram.mem_q[w] :
                                     u_top.u_ydtcm.gen_bank[1].u_ram.mem_q[w];
        endcase
        for (int unsigned h = 0; h < 2; h++) begin
          logic [31:0] a;
          a = base + 16 * w + 8 * b + 4 * h;
          if (od_tb_elf_word(a, v) == 0) od_model_write_mem(a, data[32*h+:32]);
        end
      end
    end
  endtask
`else
  task automatic copy_tcm_words(input logic [31:0] base, input int unsigned words, input int t);
  endtask
`endif

  task automatic copy_initial_registers();
    for (int unsigned r = 1; r < 32; r++) begin
      od_model_set_reg(r, u_top.u_core.u_stage_d.u_regfile.regs[r]);
    end
    for (int unsigned r = 0; r < 32; r++) begin
      od_model_set_freg(r, u_top.u_core.u_stage_d.u_fp_regfile.regs[r]);
    end
    copy_tcm_words(Cfg.itcm_base, ItcmWords, 0);
    copy_tcm_words(Cfg.xdtcm_base, XdtcmWords, 1);
    copy_tcm_words(Cfg.ydtcm_base, YdtcmWords, 2);
  endtask

  // ------------------------------------------------------------------------------------------
  // Program load: TCM word w of bank b holds the TCM's 64-bit word w * banks + b.
  // ------------------------------------------------------------------------------------------
  localparam int unsigned ItcmWords = od_bank_words(Cfg.itcm_bytes, Cfg.tcm_banks);
  localparam int unsigned XdtcmWords = od_bank_words(Cfg.xdtcm_bytes, Cfg.tcm_banks);
  localparam int unsigned YdtcmWords = od_bank_words(Cfg.ydtcm_bytes, Cfg.tcm_banks);

  int unsigned words_loaded;
  string       elf_path;

  // Reads the ELF image's 64-bit word at addr; returns 1 if the ELF file covers any of it.
  function automatic bit elf_dword(input logic [31:0] addr, output logic [63:0] data);
    int unsigned lo;
    int unsigned hi;
    bit          found;
    found = 1'b0;
    if (od_tb_elf_word(addr, lo) != 0) found = 1'b1;
    if (od_tb_elf_word(addr + 32'd4, hi) != 0) found = 1'b1;
    data = {hi, lo};
    return found;
  endfunction

  // Writes every word the ELF file covers into the RAM models (non-blocking, like the RAM's
  // own write port, while reset holds the core). The behavioural RAM model only: with the
  // ASAP7 macro mapping (OD_TECH_ASAP7) the program is loaded through the AXI slave port.
  task automatic load_program();
`ifdef OD_TECH_ASAP7
    $fatal(1, "the ASAP7 RAM mapping has no backdoor: load with +load=axi");
`else
    logic [63:0] data;
    words_loaded = 0;
    for (int unsigned w = 0; w < ItcmWords; w++) begin
      if (elf_dword(Cfg.itcm_base + 16 * w, data)) begin
        u_top.u_itcm.gen_bank[0].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
      if (elf_dword(Cfg.itcm_base + 16 * w + 8, data)) begin
        u_top.u_itcm.gen_bank[1].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
    end
    if (words_loaded == 0) $fatal(1, "%s has nothing in the ITCM", elf_path);
    for (int unsigned w = 0; w < XdtcmWords; w++) begin
      if (elf_dword(Cfg.xdtcm_base + 16 * w, data)) begin
        u_top.u_xdtcm.gen_bank[0].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
      if (elf_dword(Cfg.xdtcm_base + 16 * w + 8, data)) begin
        u_top.u_xdtcm.gen_bank[1].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
    end
    for (int unsigned w = 0; w < YdtcmWords; w++) begin
      if (elf_dword(Cfg.ydtcm_base + 16 * w, data)) begin
        u_top.u_ydtcm.gen_bank[0].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
      if (elf_dword(Cfg.ydtcm_base + 16 * w + 8, data)) begin
        u_top.u_ydtcm.gen_bank[1].u_ram.mem_q[w] <= data;
        words_loaded++;
      end
    end
    $display("[tb] loaded %0d 64-bit words", words_loaded);
`endif
  endtask

  // Fills the AXI slave agent's memory window from the ELF file.
  task automatic load_axi_memory();
    logic [63:0] data;
    int unsigned n;
    n = 0;
    env.axi_mem.mem_base = AxiMemBase;
    env.axi_mem.mem_bytes = AxiMemBytes;
    env.axi_mem.dev_base = TestDevBase;
    env.axi_mem.dev_bytes = TestDevBytes;
    env.axi_mem.io_base = AxiDevBase;
    env.axi_mem.io_bytes = AxiDevBytes;
    env.axi_mem.silent_base = '{AxiSilentDevBase, AxiSilentMemBase};
    env.axi_mem.silent_bytes = AxiSilentBytes;
    env.axi_mem.late_base = AxiLateBase;
    env.axi_mem.late_bytes = AxiLateBytes;
    env.axi_mem.late_latency = AxiLateLatency;
    for (int unsigned a = 0; a < AxiMemBytes; a += 8) begin
      if (elf_dword(AxiMemBase + a, data)) begin
        for (int unsigned l = 0; l < 8; l++) begin
          env.axi_mem.write_byte(AxiMemBase + a + l, data[8*l+:8]);
        end
        n++;
      end
    end
    if (n != 0) $display("[tb] loaded %0d 64-bit words into the AXI memory", n);
  endtask

  // ------------------------------------------------------------------------------------------
  // End of test: a store to tohost, seen on the retirement channels (sampled between edges)
  // ------------------------------------------------------------------------------------------
  logic [31:0] tohost_addr;
  logic        tohost_hit;
  logic [31:0] tohost_value;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && !tohost_hit) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (!tohost_hit && rvfi[s].valid === 1'b1 && rvfi[s].trap === 1'b0 &&
            rvfi[s].mem_wmask != 4'h0 && rvfi[s].mem_addr == tohost_addr) begin
          tohost_hit = 1'b1;
          tohost_value = rvfi[s].mem_wdata;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Test flow
  // ------------------------------------------------------------------------------------------
  od_env           env;
  od_test_program  test;
  string           trace_path;
  longint unsigned watchdog;
  longint unsigned cycles;
  longint unsigned reset_at;
  bit              reset_done = 1'b0;

  function automatic string cfg_name();
    if (CfgSel == 1) return "sensor-hub";
    return "npu-control";
  endfunction

  // ITCM core-port reads (fetch): all of them, and those of the lines in [lb_window_start,
  // lb_window_end) after the first back edge to lb_window_start retires, when the program
  // defines both symbols; a loop-buffer test requires zero reads in that window.
  logic [31:0]     lb_win_lo;
  logic [31:0]     lb_win_hi;
  bit              lb_win_armed = 1'b0;
  longint unsigned itcm_reads = 0;
  longint unsigned itcm_win_reads = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (u_top.u_itcm.core_req_i.req === 1'b1 && u_top.u_itcm.core_req_i.we === 1'b0 &&
          u_top.u_itcm.core_rsp_o.gnt === 1'b1) begin
        itcm_reads++;
        if (lb_win_armed && u_top.u_itcm.core_req_i.addr >= {lb_win_lo[31:3], 3'b000} &&
            u_top.u_itcm.core_req_i.addr < lb_win_hi) begin
          itcm_win_reads++;
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (lb_win_hi != 32'h0 && rvfi[s].valid === 1'b1 && rvfi[s].trap === 1'b0 &&
            rvfi[s].pc_wdata == lb_win_lo && rvfi[s].pc_rdata >= lb_win_lo &&
            rvfi[s].pc_rdata < lb_win_hi) begin
          lb_win_armed = 1'b1;
        end
      end
    end
  end

  // ITCM reads of the lines of a locked loop, per iteration, on both core read ports, when the
  // program defines the table lb_lines (od_lb_line_monitor); ITCM reads of a loop's lines in
  // given passes, when it defines the table lb_passes (od_lb_pass_monitor).
  od_lb_line_monitor lb_line_mon;
  od_lb_pass_monitor lb_pass_mon;

  // Granted ITCM reads of the cycle on the line port and on the next-line port, to both
  // monitors. The pass monitor takes the cycle's retirements before its reads, so that a
  // window counts the reads of the cycle in which its start instruction retires (a refetch
  // after it can read in that cycle); the line monitor takes them after.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (lb_pass_mon != null && rvfi[s].valid === 1'b1) lb_pass_mon.retire(rvfi[s]);
      end
      if (u_top.u_itcm.core_req_i.req === 1'b1 && u_top.u_itcm.core_req_i.we === 1'b0 &&
          u_top.u_itcm.core_rsp_o.gnt === 1'b1) begin
        if (lb_line_mon != null) lb_line_mon.read(u_top.u_itcm.core_req_i.addr);
        if (lb_pass_mon != null) lb_pass_mon.read(u_top.u_itcm.core_req_i.addr);
      end
      if (u_top.u_itcm.core_next_req_i.req === 1'b1 &&
          u_top.u_itcm.core_next_rsp_o.gnt === 1'b1) begin
        if (lb_line_mon != null) lb_line_mon.read(u_top.u_itcm.core_next_req_i.addr);
        if (lb_pass_mon != null) lb_pass_mon.read(u_top.u_itcm.core_next_req_i.addr);
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (lb_line_mon != null && rvfi[s].valid === 1'b1) lb_line_mon.retire(rvfi[s]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Program load through the AXI slave port, read-back, and DMA traffic during the run
  // ------------------------------------------------------------------------------------------
  string         load_mode;
  string         traffic_kind;
  bit            expect_wrap;
  od_axi_loader  axi_loader;
  od_axi_traffic axi_traffic;

  task automatic load_program_apb();
    od_dbg_loader dbg_loader;
    dbg_loader = new(env);
    dbg_loader.add_region(Cfg.itcm_base, Cfg.itcm_bytes);
    dbg_loader.add_region(Cfg.xdtcm_base, Cfg.xdtcm_bytes);
    dbg_loader.add_region(Cfg.ydtcm_base, Cfg.ydtcm_bytes);
    dbg_loader.load();
  endtask

  task automatic load_program_axi();
    axi_loader = new(env.axi_mst);
    axi_loader.add_region(Cfg.itcm_base, Cfg.itcm_bytes);
    if (axi_loader.words() == 0) $fatal(1, "%s has nothing in the ITCM", elf_path);
    axi_loader.add_region(Cfg.xdtcm_base, Cfg.xdtcm_bytes);
    axi_loader.add_region(Cfg.ydtcm_base, Cfg.ydtcm_bytes);
    axi_loader.load();
    $display("[tb] loaded %0d 64-bit words through AXI in %0d bursts", axi_loader.words(),
             axi_loader.burst_first.size());
    if ($test$plusargs("axi_readback")) begin
      axi_loader.check_slverr(Cfg.itcm_base, Cfg.itcm_bytes);
      axi_loader.check_slverr(Cfg.ydtcm_base, Cfg.ydtcm_bytes);
      axi_loader.readback();
      $display("[tb] AXI read-back: %0d words compared with the ELF, SLVERR checked, %0d errors",
               axi_loader.reads_checked, axi_loader.errors);
    end
    if (axi_loader.errors != 0) $fatal(1, "AXI program load: %0d errors", axi_loader.errors);
  endtask

  // Free region: the upper half of the Y DTCM (at most 4 KB), unless given by plusargs.
  task automatic start_axi_traffic(input string kind);
    logic [31:0] base;
    int unsigned bytes;
    int unsigned beats;
    int unsigned bank;
    logic [1:0]  burst;
    logic [63:0] data;
    if (!$value$plusargs("axi_traffic_base=%h", base)) base = Cfg.ydtcm_base + Cfg.ydtcm_bytes / 2;
    if (!$value$plusargs("axi_traffic_bytes=%d", bytes)) begin
      bytes = (Cfg.ydtcm_bytes / 2 > 4096) ? 4096 : Cfg.ydtcm_bytes / 2;
    end
    if (!$value$plusargs("axi_traffic_bank=%d", bank)) bank = 0;
    burst = (kind == "fixed" || kind == "both") ? `OD_AXI_BURST_FIXED : `OD_AXI_BURST_INCR;
    // A FIXED burst has at most 16 beats (AMBA AXI protocol specification, "Burst length");
    // the slave refuses a longer one.
    if (!$value$plusargs("axi_traffic_beats=%d", beats)) begin
      beats = (burst == `OD_AXI_BURST_FIXED) ? 16 : 64;
    end
    if (burst == `OD_AXI_BURST_FIXED && beats > 16) begin
      $fatal(1, "+axi_traffic_beats=%0d: a FIXED burst has at most 16 beats", beats);
    end
    if (kind == "both") bytes = (bytes > Cfg.xdtcm_bytes / 4) ? Cfg.xdtcm_bytes / 4 : bytes;
    axi_traffic = new(env.axi_mst, base, bytes, beats, burst, bank);
    if (kind == "both") begin
      if (!$value$plusargs("axi_traffic_xbase=%h", base)) begin
        base = Cfg.xdtcm_base + Cfg.xdtcm_bytes / 4;
      end
      axi_traffic.add_region(base);
    end
    foreach (axi_traffic.regions[g]) begin
      for (int unsigned off = 0; off < bytes; off += 8) begin
        if (od_axi_loader::elf_dword(axi_traffic.regions[g] + off, data)) begin
          $fatal(1, "AXI traffic region %08x + %0d overlaps the program at %08x",
                 axi_traffic.regions[g], bytes, axi_traffic.regions[g] + off);
        end
      end
    end
    axi_traffic.prepare();
    $display("[tb] AXI traffic: %s bursts of %0d beats into %08x + %0d bytes (bank %0d)", kind,
             beats, base, bytes, bank);
    axi_traffic.run();
  endtask

  // AXI beats and cycles between the retirement of bench_window_start and of bench_window_end
  // (symbols of the program), and slave requests meeting the core's Y DTCM access at the
  // program's modulo wrap (wrap_ybuf_last: the element whose post-modify wraps the pointer),
  // counted in that window when the program has one.
  logic [31:0]     win_start_pc;
  logic [31:0]     win_end_pc;
  logic [31:0]     wrap_addr;
  bit              win_open = 1'b0;
  bit              win_done = 1'b0;
  longint unsigned win_cycles = 0;
  longint unsigned win_w_beats = 0;
  longint unsigned win_r_beats = 0;
  longint unsigned wrap_cycles = 0;
  longint unsigned wrap_conflicts = 0;
  longint unsigned wrap_slave_grants = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (win_open && !win_done) begin
        win_cycles++;
        if (u_axi_slv_if.req.w_valid === 1'b1 && u_axi_slv_if.resp.w_ready === 1'b1) begin
          win_w_beats++;
        end
        if (u_axi_slv_if.resp.r_valid === 1'b1 && u_axi_slv_if.req.r_ready === 1'b1) begin
          win_r_beats++;
        end
      end
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (win_start_pc != 32'h0 && rvfi[s].valid === 1'b1 && rvfi[s].trap === 1'b0) begin
          if (rvfi[s].pc_rdata == win_start_pc) win_open = 1'b1;
          if (rvfi[s].pc_rdata == win_end_pc && win_open) win_done = 1'b1;
        end
      end
      // Inside the program's window when it has one: the core's Y request at the wrap
      // address with a slave request for that bank (a conflict); and the slave granted that
      // bank while the dual load of the wrap address is in E1 (the core's request then
      // refused, the slave's forced slot).
      if (wrap_addr != 32'h0 && (win_start_pc == 32'h0 || (win_open && !win_done))) begin
        if (u_top.u_ydtcm.core_req_i.req === 1'b1 &&
            u_top.u_ydtcm.core_req_i.addr[31:2] == wrap_addr[31:2]) begin
          wrap_cycles++;
          if (u_top.u_ydtcm.slv_req_i.req === 1'b1 &&
              u_top.u_ydtcm.slv_req_i.addr[3] == wrap_addr[3]) begin
            wrap_conflicts++;
          end
        end
        if (u_top.u_core.u_mem_pipe.u_lsu.e1_valid_i === 1'b1 &&
            u_top.u_core.u_mem_pipe.u_lsu.e1_dual_i === 1'b1 &&
            u_top.u_core.u_mem_pipe.u_lsu.e1_addr_y_i[31:2] == wrap_addr[31:2] &&
            u_top.u_ydtcm.slv_req_i.req === 1'b1 &&
            u_top.u_ydtcm.slv_req_i.addr[3] == wrap_addr[3] &&
            u_top.u_ydtcm.slv_rsp_o.gnt === 1'b1) begin
          wrap_slave_grants++;
        end
      end
    end
  end

  // The program's table axi_counts against the AXI memory agent's counts (since the last
  // reset); the device window's totals must equal the table's sums.
  function automatic void check_axi_counts(inout bit pass, inout string reason);
    logic [31:0] table_addr;
    int unsigned n;
    int unsigned a;
    int unsigned exp_r;
    int unsigned exp_w;
    int unsigned got_r;
    int unsigned got_w;
    int unsigned sum_r;
    int unsigned sum_w;
    table_addr = od_tb_elf_symbol("axi_counts");
    n = (table_addr == 32'h0) ? 0 : od_model_read_mem(table_addr);
    if (n == 0 || n > AxiCountsMax) begin
      if (pass) reason = $sformatf("+axi_counts: no table axi_counts (%0d records)", n);
      pass = 1'b0;
      return;
    end
    sum_r = 0;
    sum_w = 0;
    for (int unsigned k = 0; k < n; k++) begin
      a = od_model_read_mem(table_addr + 4 + 12 * k);
      exp_r = od_model_read_mem(table_addr + 8 + 12 * k);
      exp_w = od_model_read_mem(table_addr + 12 + 12 * k);
      got_r = env.axi_mem.rd_count.exists(a) ? env.axi_mem.rd_count[a] : 0;
      got_w = env.axi_mem.wr_count.exists(a) ? env.axi_mem.wr_count[a] : 0;
      if (env.axi_mem.in_io_window(a)) begin
        sum_r += exp_r;
        sum_w += exp_w;
      end
      $display("axi_count addr=%08x reads=%0d (expected %0d) writes=%0d (expected %0d)", a, got_r,
               exp_r, got_w, exp_w);
      if (pass && (got_r != exp_r || got_w != exp_w)) begin
        pass = 1'b0;
        reason = $sformatf("AXI address %08x: %0d reads, %0d writes; the program executed %0d, %0d",
                           a, got_r, got_w, exp_r, exp_w);
      end
    end
    $display("axi_count device_window reads=%0d (table %0d) writes=%0d (table %0d)",
             env.axi_mem.io_total(1'b0), sum_r, env.axi_mem.io_total(1'b1), sum_w);
    if (pass && (env.axi_mem.io_total(1'b0) != sum_r || env.axi_mem.io_total(1'b1) != sum_w)) begin
      pass = 1'b0;
      reason = "accesses to device addresses outside the program's table";
    end
  endfunction

  // After a reset under traffic: the reset happened, the slave-port traffic went on after it.
  function automatic void check_reset_run(inout bit pass, inout string reason);
    $display("reset_under_traffic at=%0d done=%0d slave_bursts_after=%0d", reset_at, reset_done,
             (axi_traffic == null) ? 0 : axi_traffic.bursts_after_reset);
    if (pass && (!reset_done || axi_traffic == null || axi_traffic.bursts_after_reset == 0)) begin
      pass = 1'b0;
      reason = "+reset_at: no reset under slave-port traffic, or no traffic after it";
    end
  endfunction

  // Reset under traffic: both resets low for ResetCycles cycles while the slave-port traffic
  // and the core's AXI accesses go on; the program is reloaded meanwhile, the AXI memory
  // agent's memory and counts and the reference model restart, and the core runs the program
  // again from the boot address.
  task automatic reset_under_traffic();
    $display(
        "[tb] reset asserted at cycle %0d with %0d master-port and %0d slave-port bursts in flight",
        cycles, env.axi_mem.in_flight(), env.axi_mst.in_flight());
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    repeat (2) @(posedge clk);
    load_program();
    env.axi_mem.mem.delete();
    load_axi_memory();
    env.axi_mem.clear_counts();
    if (env.sb.init(elf_path, CfgSel) != 0) $fatal(1, "reference model restart failed");
    env.sb.expected_order = 0;
    env.sb.prev_trap = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    reset_done = 1'b1;
  endtask

  // A reset of the core alone, asked for by a test (env.core_reset_req): rst_n low for
  // ResetCycles cycles while dbg_rst_n stays high, the program reloaded meanwhile and the
  // reference model restarted, as for a reset under traffic; fetch_enable_i low after it with
  // env.core_reset_fetch_off.
  task automatic core_reset_only();
    wait_reset_time();
    $display("[tb] core reset at cycle %0d, %0t ps (the debug reset stays released)", cycles,
             $time);
    rst_n = 1'b0;
    fetch_enable = 1'b0;
    repeat (2) @(posedge clk);
    load_program();
    if (env.sb.init(elf_path, CfgSel) != 0) $fatal(1, "reference model restart failed");
    env.sb.expected_order = 0;
    env.sb.prev_trap = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    fetch_enable = !env.core_reset_fetch_off;
    env.core_reset_req = 1'b0;
  endtask

  // A test's reset at a given time: waits until env.reset_time_ps when that is ahead (the time
  // is then taken as used), and records the time of the assertion.
  task automatic wait_reset_time();
    // constant delays only (a computed delay is a zero-delay hazard for Verilator's scheduler)
    while ($time + 1000 <= env.reset_time_ps) #1000;
    while ($time < env.reset_time_ps) #1;
    env.reset_time_ps = 0;
    env.reset_asserted_ps = $time;
  endtask

  // A reset of the debug domain alone, asked for by a test (env.dbg_reset_req): dbg_rst_n low
  // for DbgResetCycles debug cycles while rst_n stays high; the core and the program go on.
  task automatic dbg_reset_only();
    wait_reset_time();
    $display("[tb] debug reset at cycle %0d, %0t ps (the core reset stays released)", cycles,
             $time);
    dbg_rst_n = 1'b0;
    repeat (DbgResetCycles) @(posedge dbg_clk);
    #1;
    dbg_rst_n = 1'b1;
    env.dbg_reset_req = 1'b0;
  endtask

  // True when name is one of the colon-separated names of list.
  function automatic bit corner_named(input string list, input string name);
    int start;
    start = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ":") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  task automatic finish_test(input bit pass, input string reason);
    // Let the monitor see the instructions of the last cycle.
    @(posedge clk);
    #1;
    env.mon.close();
    if (axi_traffic != null) begin
      axi_traffic.stop = 1'b1;
      $display("axi_traffic write_bursts=%0d read_bursts=%0d errors=%0d", axi_traffic.write_bursts,
               axi_traffic.read_bursts, axi_traffic.errors);
      if (pass && axi_traffic.errors != 0) begin
        pass = 1'b0;
        reason = $sformatf("AXI traffic: %0d errors", axi_traffic.errors);
      end
    end
    $display("axi_slave_port bursts=%0d aborted=%0d unexpected_responses=%0d resets=%0d",
             env.axi_mst.bursts_done, env.axi_mst.bursts_aborted, env.axi_mst.unexpected,
             env.axi_mst.resets);
    if (pass && env.axi_mst.unexpected != 0) begin
      pass = 1'b0;
      reason = $sformatf("%0d AXI slave-port responses nobody waited for", env.axi_mst.unexpected);
    end
    if (env.axi_mem.ooo) begin
      $display("axi_mem reordered_responses=%0d", env.axi_mem.reordered);
      if (pass && $test$plusargs("expect_reorder") && env.axi_mem.reordered == 0) begin
        pass = 1'b0;
        reason = "+expect_reorder: the AXI memory agent never answered out of order";
      end
    end
    if (reset_at != 0) check_reset_run(pass, reason);
    if ($test$plusargs("axi_counts")) check_axi_counts(pass, reason);
    if (win_start_pc != 32'h0) begin
      $display("axi_window cycles=%0d w_beats=%0d r_beats=%0d closed=%0d", win_cycles, win_w_beats,
               win_r_beats, win_done);
    end
    if (wrap_addr != 32'h0) begin
      $display("modulo_wrap core_accesses=%0d slave_conflicts=%0d slave_grants=%0d", wrap_cycles,
               wrap_conflicts, wrap_slave_grants);
      if (pass && expect_wrap && wrap_conflicts == 0) begin
        pass = 1'b0;
        reason = "no slave request met the core at the modulo wrap";
      end
      // The corner case asks for the slave's beat granted in the wrap cycle itself (its
      // starvation slot on the bank the dual load holds), not only for a request there.
      if (pass && expect_wrap && wrap_slave_grants == 0) begin
        pass = 1'b0;
        reason = "no slave grant on the bank of the modulo wrap in the wrap cycle";
      end
    end
    if (lb_line_mon != null) lb_line_mon.check(pass, reason);
    if (lb_pass_mon != null) lb_pass_mon.check(pass, reason);
    $display("itcm_reads=%0d window_reads=%0d", itcm_reads, itcm_win_reads);
    if (pass && lb_win_hi != 32'h0 && (!lb_win_armed || itcm_win_reads != 0)) begin
      pass = 1'b0;
      reason = $sformatf({"loop-buffer window [%08x, %08x): %0d ITCM reads after the first ",
                          "iteration (armed %0d)"}, lb_win_lo, lb_win_hi, itcm_win_reads,
                         lb_win_armed);
    end
    // Let the last B responses return, then compare the sticky bus error with the model.
    repeat (2 * env.axi_mem.max_latency + 16) @(posedge clk);
    $display("bus_error=%0d model_bus_errors=%0d", bus_error, od_model_bus_errors());
    if (pass && (bus_error !== (od_model_bus_errors() != 0))) begin
      pass = 1'b0;
      reason = $sformatf("bus_error_o %0b, reference model saw %0d store errors", bus_error,
                         od_model_bus_errors());
    end
    if ($test$plusargs("expect_berr_each")) begin
      $display("bus_error_pulses_missing=%0d", od_model_bus_errors_unreported());
      if (pass && od_model_bus_errors_unreported() != 0) begin
        pass = 1'b0;
        reason = $sformatf("+expect_berr_each: %0d failing stores without a bus-error pulse",
                           od_model_bus_errors_unreported());
      end
    end
    // Corner cases of the requirements seen by the reference model, and the entries it saw
    // withdrawn by a re-vector (withdrawn_entry); +expect_corner=A:B:... fails the test unless
    // each named one happened.
    begin
      string names[5] = '{"irq_loop_end_refill", "mac_pred_irq", "shadow_morph",
                          "step_loop_end", "withdrawn_entry"};
      string want;
      string line;
      line = "corners";
      if (!$value$plusargs("expect_corner=%s", want)) want = "";
      for (int k = 0; k < 5; k++) begin
        line = {line, $sformatf(" %s=%0d", names[k], od_model_corner_count(k))};
        if (pass && corner_named(want, names[k]) && od_model_corner_count(k) == 0) begin
          pass = 1'b0;
          reason = $sformatf("corner case %s did not happen", names[k]);
        end
      end
      $display("%s", line);
    end
    $display("cycles=%0d retired=%0d compared=%0d", cycles, env.mon.retired, env.sb.compared);
    // cycles: core cycles from fetch enable to the end of the test; retired: retired
    // instructions (both slots); compared: of them, those checked against the reference model.
    $display("IPC=%.3f (retired / cycles)",
             (cycles == 0) ? 0.0 : real'(env.mon.retired) / real'(cycles));
    if (pass && !env.sb.failed) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %s", env.sb.failed ? env.sb.fail_msg : reason);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    // Both resets fall shortly after time 0, so that every asynchronous reset sees an edge
    // whatever the random initial state, before the first clock edge.
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    fetch_enable = 1'b0;
    // The debug unit's crossing reset is the AND of the two synchronized resets: so that it
    // falls with an edge too, both reset synchronizers start out of reset.
    force u_top.u_rst_sync_core.chain_q = '1;
    force u_top.u_rst_sync_dbg.chain_q = '1;
    #1;
    release u_top.u_rst_sync_core.chain_q;
    release u_top.u_rst_sync_dbg.chain_q;
    #99;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    tohost_hit = 1'b0;
    tohost_value = '0;
    cycles = 0;

    if (!$value$plusargs("elf=%s", elf_path)) $fatal(1, "missing +elf=PATH");
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = WatchdogDefault;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (od_tb_elf_load(elf_path) != 0) $fatal(1, "cannot load %s", elf_path);
    // Every loaded byte must land in a TCM or in the AXI memory agent's window: a program
    // linked for another configuration, or past the end of a TCM, stops here.
    begin
      int unsigned unplaced;
      int unsigned first;
      first = od_tb_elf_unplaced(
          Cfg.itcm_base,
          Cfg.itcm_bytes,
          Cfg.xdtcm_base,
          Cfg.xdtcm_bytes,
          Cfg.ydtcm_base,
          Cfg.ydtcm_bytes,
          AxiMemBase,
          AxiMemBytes,
          unplaced
      );
      if (unplaced != 0) begin
        $fatal(1, "%s: %0d loaded bytes outside the TCMs and the AXI memory, the first at %08x",
               elf_path, unplaced, first);
      end
    end
    tohost_addr = od_tb_elf_symbol("tohost");
    lb_win_lo = od_tb_elf_symbol("lb_window_start");
    lb_win_hi = od_tb_elf_symbol("lb_window_end");
    if (tohost_addr == 32'h0) $fatal(1, "%s has no tohost symbol", elf_path);
    lb_line_mon = new();
    if (!lb_line_mon.load()) lb_line_mon = null;
    lb_pass_mon = new();
    if (!lb_pass_mon.load()) lb_pass_mon = null;
    win_start_pc = od_tb_elf_symbol("bench_window_start");
    win_end_pc = od_tb_elf_symbol("bench_window_end");
    wrap_addr = od_tb_elf_symbol("wrap_ybuf_last");
    expect_wrap = $test$plusargs("expect_wrap_conflict");
`ifdef OD_TECH_ASAP7
    if (!$value$plusargs("load=%s", load_mode)) load_mode = "axi";
`else
    if (!$value$plusargs("load=%s", load_mode)) load_mode = "backdoor";
`endif
    if (load_mode != "backdoor" && load_mode != "axi" && load_mode != "apb") begin
      $fatal(1, "+load=backdoor|axi|apb");
    end
    $display("[tb] config %s, program %s, tohost %08x, watchdog %0d cycles", cfg_name(), elf_path,
             tohost_addr, watchdog);

    env = new(u_rvfi_if, u_axi_mst_if, u_axi_slv_if, u_apb_if, u_irq_if, u_probe_if);
    env.edge_vif = u_dbg_edge_if;
    test = new(env, elf_path, CfgSel);
    env.mon.tohost_addr = tohost_addr;
    if ($value$plusargs("trace=%s", trace_path)) env.mon.open_trace(trace_path);

    // Backdoor load while reset is asserted.
    repeat (2) @(posedge clk);
    if (load_mode == "backdoor") load_program();
    load_axi_memory();
    env.axi_mem.enabled = 1'b1;

    fork
      test.run();
    join_none
    repeat (ResetCycles) @(posedge clk);
    copy_initial_registers();
    #1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    if (load_mode == "axi" || $test$plusargs("axi_traffic")) begin
      // The slave leaves reset through the reset synchronizer; fetch stays disabled.
      repeat (4) @(posedge clk);
      if (load_mode == "axi") load_program_axi();
      if ($value$plusargs("axi_traffic=%s", traffic_kind)) start_axi_traffic(traffic_kind);
      @(posedge clk);
      #1;
    end
    // +load=apb: fetch stays disabled; the debugger loads the program and its resume starts
    // fetch
    if (load_mode == "apb") begin
      repeat (4) @(posedge clk);
      load_program_apb();
    end else begin
      fetch_enable = 1'b1;
    end

    forever begin
      @(negedge clk);
      cycles++;
      if (reset_at != 0 && cycles >= reset_at && !reset_done && env.axi_mem.in_flight() != 0 &&
          env.axi_mst.in_flight() != 0) begin
        if (tohost_hit) $fatal(1, "+reset_at=%0d: the program ended before the reset", reset_at);
        reset_under_traffic();
      end
      if (env.core_reset_req) core_reset_only();
      if (env.dbg_reset_req) dbg_reset_only();
      if (env.sb.failed) begin
        finish_test(1'b0, "scoreboard mismatch");
      end else if (tohost_hit) begin
        if (tohost_value == 32'h1) begin
          finish_test(1'b1, "");
        end else begin
          finish_test(
              1'b0, $sformatf(
              "program reported failure code %0d (tohost %08x)", tohost_value >> 1, tohost_value));
        end
      end else if (cycles >= watchdog) begin
        finish_test(1'b0, $sformatf("watchdog: no end of test after %0d cycles", cycles));
      end
    end
  end

endmodule
