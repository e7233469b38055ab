// od_debug_tb: unit test of the debug unit (od_debug with od_debug_core) across its crossing.
//
// Core clock 400 MHz; debug clock 100 MHz in even phases and 70 MHz in odd ones (both
// resets held while the period changes; random phase). Each phase runs random debugger
// sequences (od_debug_tb_seq) through the APB master against the behavioural core model, with
// the scoreboard predicting and checking every transfer; a reset process asserts the core or
// the debug reset at random times under traffic. The loop-buffer model answers the debug read
// port from lb_entry() with a per-phase epoch. At the end, traffic stops, the core is halted
// and STATUS and COUNT must equal the core model's exactly. Prints "debug: N checks, M
// mismatches" and the access cycles per kind and ratio; exits non-zero on a mismatch, on
// fewer than MinChecks checks or on a halt cause never reached. Plusargs: +ops=N per phase
// (default 1500), +phases=N (default 6), +ratio=100 or +ratio=70 to keep one debug clock,
// +seed=S (printed; the simulator's seed is +verilator+seed+S). CfgSel: 0 npu-control,
// 1 sensor-hub.
module od_debug_tb #(
  parameter int CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  import od_pkg::*;
  import od_debug_tb_pkg::*;

  localparam od_cfg_t Cfg = (CfgSel == 1) ? OD_CFG_SENSOR_HUB : OD_CFG_NPU_CONTROL;
  localparam int unsigned NumBp = Cfg.dbg_breakpoints;
  localparam int unsigned NumWp = Cfg.dbg_watchpoints;
  localparam int unsigned LbWayW = od_clog2(Cfg.lb_ways);
  localparam int unsigned LbSetW = od_clog2(Cfg.lb_lines / Cfg.lb_ways);
  localparam int unsigned LbTagW = 32 - $clog2(FETCH_BYTES) - LbSetW;
  localparam int unsigned CoreHalfPs = 1250;
  localparam longint unsigned MinChecks = 40000;

  if (CfgSel != 0 && CfgSel != 1) begin : gen_check_cfg_sel
    $fatal(1, "od_debug_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  logic        clk;
  logic        dbg_clk;
  logic        rst_n;
  logic        dbg_rst_n;
  logic        rst_core_n;
  logic        rst_dbg_n;
  logic        sync_core_n;
  logic        sync_dbg_n;
  logic        start;
  int unsigned dbg_half_ps;

  initial begin
    clk = 1'b0;
    forever #(CoreHalfPs) clk = ~clk;
  end

  initial begin
    dbg_clk = 1'b0;
    dbg_half_ps = 5000;
    // random phase against the core clock, in 1 ps steps
    repeat ($urandom_range(4999) + 1) #1;
    forever begin
      if (dbg_half_ps == 7143) #7143;
      else #5000;
      dbg_clk = ~dbg_clk;
    end
  end

  od_reset_sync u_rst_sync_core (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .rst_no (sync_core_n)
  );

  od_reset_sync u_rst_sync_dbg (
    .clk_i  (dbg_clk),
    .rst_ni (dbg_rst_n),
    .rst_no (sync_dbg_n)
  );

  // Both synchronized resets are high in the first picosecond, so that their assertion is an
  // edge whatever the random initial state of the synchronizers.
  assign rst_core_n = start || sync_core_n;
  assign rst_dbg_n = start || sync_dbg_n;

  // ------------------------------------------------------------------------------------------
  // The design, the APB bus and the core side
  // ------------------------------------------------------------------------------------------
  od_debug_tb_apb_if apb_if (
    .clk(dbg_clk),
    .rst_n(rst_dbg_n)
  );
  od_debug_tb_core_if core_if (
    .clk(clk),
    .rst_n(rst_core_n),
    .dbg_rst_n(rst_dbg_n)
  );

  logic [31:0]        bp_addr [NumBp];
  logic [NumBp-1:0]   bp_en;
  logic [31:0]        wp_addr [NumWp];
  logic [NumWp-1:0]   wp_en;
  logic [1:0]         wp_kind [NumWp];
  logic [31:0]        wp_mask [NumWp];
  logic [LbSetW-1:0]  lb_set;
  logic [LbWayW-1:0]  lb_way;
  logic               lb_valid;
  logic               lb_lock;
  logic               lb_exec;
  logic [LbTagW-1:0]  lb_tag;
  logic [FETCH_W-1:0] lb_data;
  logic [3:0]         reg_space;
  int                 lb_epoch;

  od_debug #(
    .Cfg        (Cfg),
    .apb_req_t  (od_bus_pkg::od_apb_req_t),
    .apb_resp_t (od_bus_pkg::od_apb_resp_t),
    .mem_req_t  (od_tcm_req_t),
    .mem_rsp_t  (od_tcm_rsp_t)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_core_n),
    .dbg_clk_i      (dbg_clk),
    .dbg_rst_ni     (rst_dbg_n),
    .apb_req_i      (apb_if.req),
    .apb_resp_o     (apb_if.resp),
    .halt_req_o     (core_if.halt_req),
    .resume_req_o   (core_if.resume_req),
    .step_req_o     (core_if.step_req),
    .halted_i       (core_if.halted),
    .halted_pc_i    (core_if.halted_pc),
    .halt_cause_i   (od_debug_pkg::od_dbg_cause_e'(core_if.halt_cause)),
    .halt_index_i   (core_if.halt_index),
    .reg_req_o      (core_if.reg_req),
    .reg_we_o       (core_if.reg_we),
    .reg_space_o    (reg_space),
    .reg_addr_o     (core_if.reg_addr),
    .reg_instr_o    (core_if.reg_instr),
    .reg_wdata_o    (core_if.reg_wdata),
    .reg_rdata_i    (core_if.reg_rdata),
    .reg_ack_i      (core_if.reg_ack),
    .reg_err_i      (core_if.reg_err),
    .mem_req_o      (core_if.mem_req),
    .mem_rsp_i      (core_if.mem_rsp),
    .bp_addr_o      (bp_addr),
    .bp_en_o        (bp_en),
    .wp_addr_o      (wp_addr),
    .wp_mask_o      (wp_mask),
    .wp_en_o        (wp_en),
    .wp_kind_o      (wp_kind),
    .ebreak_halt_o  (core_if.ebreak_halt),
    .halt_on_reset_o(core_if.halt_on_reset),
    .lb_dbg_req_o   (core_if.lb_req),
    .lb_dbg_set_o   (lb_set),
    .lb_dbg_way_o   (lb_way),
    .lb_dbg_valid_i (lb_valid),
    .lb_dbg_lock_i  (lb_lock),
    .lb_dbg_exec_i  (lb_exec),
    .lb_dbg_tag_i   (lb_tag),
    .lb_dbg_data_i  (lb_data)
  );

  assign core_if.reg_space = reg_space;
  assign core_if.lb_set = 8'(lb_set);
  assign core_if.lb_way = 8'(lb_way);

  for (genvar k = 0; k < 4; k++) begin : gen_points
    if (k < NumBp) begin : gen_bp
      assign core_if.bp_addr[k] = bp_addr[k];
      assign core_if.bp_en[k] = bp_en[k];
    end else begin : gen_no_bp
      assign core_if.bp_addr[k] = '0;
      assign core_if.bp_en[k] = 1'b0;
    end
    if (k < NumWp) begin : gen_wp
      assign core_if.wp_addr[k] = wp_addr[k];
      assign core_if.wp_en[k] = wp_en[k];
      assign core_if.wp_kind[k] = wp_kind[k];
      assign core_if.wp_mask[k] = wp_mask[k];
    end else begin : gen_no_wp
      assign core_if.wp_addr[k] = '0;
      assign core_if.wp_en[k] = 1'b0;
      assign core_if.wp_kind[k] = '0;
      assign core_if.wp_mask[k] = '0;
    end
  end

  // Loop-buffer model: the debug read port is combinational, like the loop buffer's.
  always_comb begin
    lb_entry_t e;
    e = lb_entry(lb_epoch, int'(lb_set), int'(lb_way), LbTagW);
    lb_valid = e.valid;
    lb_lock = e.lock;
    lb_exec = e.exec;
    lb_tag = LbTagW'(e.tag);
    lb_data = e.data;
  end

  // ------------------------------------------------------------------------------------------
  // Environment
  // ------------------------------------------------------------------------------------------
  od_debug_tb_core_model core;
  od_debug_tb_apb_master apb;
  od_debug_tb_scoreboard sb;
  od_debug_tb_seq        seq;
  bit                    traffic_resets;

  // Reset monitor for the scoreboard: every edge of either synchronized reset.
  initial begin
    wait (sb != null);
    forever begin
      @(rst_core_n or rst_dbg_n);
      sb.rst_events++;
      sb.last_rst_t = $time;
      sb.core_rst_n = rst_core_n;
      sb.dbg_rst_n = rst_dbg_n;
      if (!rst_core_n || !rst_dbg_n) sb.reset_crossing();
      if (!rst_core_n) sb.reset_core();
      if (!rst_dbg_n) sb.reset_debug();
    end
  end

  // Resets under traffic: either domain, at random times while traffic_resets is set.
  initial begin
    forever begin
      repeat ($urandom_range(60000, 20000)) #1000;
      if (traffic_resets) begin
        if ($urandom_range(1) == 0) begin
          rst_n = 1'b0;
          repeat ($urandom_range(200, 5)) #1000;
          rst_n = 1'b1;
        end else begin
          dbg_rst_n = 1'b0;
          repeat ($urandom_range(200, 20)) #1000;
          dbg_rst_n = 1'b1;
        end
      end
    end
  end

  initial begin
    int unsigned ops;
    int unsigned phases;
    int unsigned ratio;
    int          seed;
    bit [31:0]   r;
    bit          ok;
    longint unsigned total_mismatches;
    if (!$value$plusargs("ops=%d", ops)) ops = 1500;
    if (!$value$plusargs("phases=%d", phases)) phases = 6;
    if (!$value$plusargs("ratio=%d", ratio)) ratio = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 0;
    $display("od_debug_tb: CfgSel %0d, seed %0d, %0d phases of %0d operations", CfgSel, seed,
             phases, ops);
    // an edge on both resets at the start, whatever their random initial value
    start = 1'b1;
    rst_n = 1'b1;
    dbg_rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    dbg_rst_n = 1'b0;
    start = 1'b0;
    traffic_resets = 1'b0;
    lb_epoch = 0;
    core = new(core_if, NumBp, NumWp);
    apb = new(apb_if);
    apb.idle();
    sb = new(apb, core, core_if, NumBp, NumWp, Cfg.lb_lines, Cfg.lb_ways);
    seq = new(sb, NumBp, NumWp, Cfg.lb_lines);
    fork
      core.run();
    join_none
    for (int unsigned p = 0; p < phases; p++) begin
      bit slow;
      slow = (ratio == 70) || (ratio == 0 && p[0]);
      rst_n = 1'b0;
      dbg_rst_n = 1'b0;
      #100000;
      dbg_half_ps = slow ? 7143 : 5000;
      lb_epoch = int'(p);
      sb.lb_epoch = int'(p);
      sb.window = 16 * 2 * longint'(dbg_half_ps);
      sb.cyc_min.delete();
      sb.cyc_max.delete();
      #100000;
      rst_n = 1'b1;
      repeat ($urandom_range(20)) #1000;
      dbg_rst_n = 1'b1;
      repeat (10) @(posedge dbg_clk);
      seq.seen_halted = 0;
      traffic_resets = 1'b1;
      sb.prot_random = 1'b1;
      seq.run(ops);
      sb.prot_random = 1'b0;
      traffic_resets = 1'b0;
      $display("phase %0d: debug clock %0d MHz; APB cycles per accepted transfer:", p,
               slow ? 70 : 100);
      foreach (sb.cyc_min[kind]) begin
        $display("  %-12s %0d..%0d", kind, sb.cyc_min[kind], sb.cyc_max[kind]);
      end
    end
    // Quiesce: no reset, core halted, status exact.
    #2000000;
    repeat (40) @(posedge dbg_clk);
    wr_halt();
    repeat (60) @(posedge dbg_clk);
    sb.access(A_STATUS, 1'b0, 0, 0, r, ok);
    sb.check(ok && r[0] == 1'b1 && r[0] == core.halted, "core not halted at the end");
    sb.check(r[3:1] == 3'(core.cause) && r[5:4] == 2'(core.index), $sformatf(
             "final STATUS %h, core cause %0d index %0d", r, core.cause, core.index));
    sb.access(A_COUNT, 1'b0, 0, 0, r, ok);
    sb.check(ok && r == {16'(core.steps), 16'(core.halts)}, $sformatf(
             "final COUNT %h, core %0d steps %0d halts", r, core.steps, core.halts));
    total_mismatches = sb.mismatches + core.errors;
    $display("transfers not predicted (reset overlap): %0d; local errors: %0d", sb.unpredicted,
             sb.n_err_kind["local"]);
    $display("accepted: %0d register, %0d memory, %0d loop buffer, %0d resume, %0d step",
             sb.n_err_kind["reg"], sb.n_err_kind["mem"], sb.n_err_kind["lb"],
             sb.n_err_kind["resume"], sb.n_err_kind["step"]);
    $display("ACMD rejected by the core side: %0d", sb.n_err_kind["acmd_rejected"]);
    $display("PPROT refused: %0d non-secure, %0d unprivileged; memory timeouts: %0d answered late",
             sb.n_err_kind["non-secure"], sb.n_err_kind["unprivileged"], core.late_rsps);
    if (sb.n_err_kind["non-secure"] == 0 || sb.n_err_kind["unprivileged"] == 0 ||
        core.late_rsps == 0 || sb.n_err_kind["timeout"] == 0) begin
      $display("coverage goal missed: a PPROT refusal or a memory timeout of each kind");
      total_mismatches++;
    end
    $display("injected instructions that raised an exception: %0d", sb.n_err_kind["inj_exc"]);
    if (sb.n_err_kind["inj_exc"] == 0) begin
      $display("coverage goal missed: no injected exception");
      total_mismatches++;
    end
    $display("core: %0d resume, %0d step pulses; halts %0d req %0d step %0d bp %0d wp %0d ebreak",
             core.resume_pulses, core.step_pulses, core.cause_hits[C_REQ], core.cause_hits[C_STEP],
             core.cause_hits[C_BP], core.cause_hits[C_WP], core.cause_hits[C_EBREAK]);
    for (int c = C_REQ; c <= C_EBREAK; c++) begin
      if (core.cause_hits[c] == 0) begin
        $display("coverage goal missed: no halt with cause %0d", c);
        total_mismatches++;
      end
    end
    $display("debug: %0d checks, %0d mismatches", sb.checks + core.checks, total_mismatches);
    if (total_mismatches != 0) $fatal(1, "FAIL: %0d mismatches", total_mismatches);
    if (sb.checks + core.checks < MinChecks) begin
      $fatal(1, "FAIL: only %0d checks", sb.checks + core.checks);
    end
    $finish;
  end

  task automatic wr_halt();
    bit [31:0] r;
    bit        ok;
    sb.access(A_CTRL, 1'b1, 32'h1, 4'hF, r, ok);
    seq.poll_halted(40);
  endtask

endmodule
