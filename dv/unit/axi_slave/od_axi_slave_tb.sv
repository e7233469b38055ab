// od_axi_slave_tb: unit test of od_axi_slave with od_debug_mem and three od_tcm behind it.
//
// A random AXI master (od_axi_slave_tb_master) drives the slave and checks every R beat and
// B response against a byte-accurate memory model; random core-side requesters
// (od_axi_slave_tb_core) on the TCM core ports create bank conflicts, and a debugger-side
// requester (od_axi_slave_tb_dbg) shares the TCM slave ports through od_debug_mem, as in
// od_top. The slave, od_debug_mem and the TCMs run on rst_n synchronized by od_reset_sync
// (two edges later), the master on rst_n, as an SoC master on the raw reset. The model starts
// from the RAM contents (RAM backdoor mem_q). Sequence: random traffic with backpressure and
// out-of-range bursts (+txns=N) and two resets under traffic; a drain and a compare of every
// byte of the TCMs with the model; throughput of 64-beat INCR bursts into Y DTCM (no core
// traffic, core on one bank every cycle, core on the slave's next bank, FIR-like Y stream);
// a concurrent read and write; the worst-case beat wait (read and write bursts and debugger
// reads on one bank the core reads every cycle); directed forbidden bursts (read and write
// each); the reset-release sweep (first VALID on every edge from the first one the protocol
// allows, a write and a read in each order); a final compare. Every beat's wait from its TCM
// request to its grant is checked against the bound of the timing chapter. Prints the
// figures and PASS, or ends with $fatal. Plusargs: +txns=N (default 4000); the seed is the
// simulator's (+verilator+seed+N). CfgSel selects the configuration: 0 npu-control, 1
// sensor-hub.
module od_axi_slave_tb #(
  parameter int CfgSel = 0
);
  import od_pkg::*;
  import od_axi_slave_tb_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam od_cfg_t Cfg = (CfgSel == 1) ? OD_CFG_SENSOR_HUB : OD_CFG_NPU_CONTROL;
  localparam int unsigned HalfPeriodPs = 1250;
  localparam int unsigned NumTcm = 3;
  localparam longint unsigned DrainTimeout = 200_000;
  // Worst-case wait of a slave beat from its TCM request to its grant, grant cycle included
  // (timing chapter, "AXI slave traffic"): its own access, one of the other engine and one of
  // the debugger, each granted within slv_starve_limit + 2 cycles on a bank the core claims.
  localparam int unsigned BeatWaitBound = 3 * (Cfg.slv_starve_limit + 2);
  // Reset-release sweep: first VALID on edges 1 to SweepEdges after rst_n rises.
  localparam int unsigned SweepEdges = 6;
  localparam longint unsigned SweepTimeout = 1000;
  // The bench's debugger leaves this many cycles or more between its accesses, so that at
  // most one is ahead of any beat (BeatWaitBound).
  localparam int unsigned DbgGap = 2 * (Cfg.slv_starve_limit + 2) + 1;

  if (CfgSel != 0 && CfgSel != 1) begin : gen_check_cfg_sel
    $fatal(1, "od_axi_slave_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end
  if (Cfg.tcm_banks != 2) begin : gen_check_banks
    $fatal(1, "od_axi_slave_tb: the backdoor reads two TCM banks");
  end

  // ------------------------------------------------------------------------------------------
  // Clock, reset and the design
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic rst_sync_n;  // the slave's reset: rst_n released two edges later

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  od_bus_pkg::od_axi_slv_req_t  axi_req;
  od_bus_pkg::od_axi_slv_resp_t axi_resp;
  od_tcm_req_t                  axi_tcm_req [NumTcm];
  od_tcm_rsp_t                  axi_tcm_rsp [NumTcm];
  od_tcm_req_t                  slv_req   [NumTcm];
  od_tcm_rsp_t                  slv_rsp   [NumTcm];
  od_tcm_req_t                  dbg_req;
  od_tcm_rsp_t                  dbg_rsp;
  logic                         dbg_en;
  int unsigned                  dbg_tcm;
  int unsigned                  dbg_reads;
  logic [31:0]                  dbg_base;
  int unsigned                  dbg_bytes;
  od_biu_req_t                  unused_biu_req;
  od_tcm_rsp_t                  unused_biu_rsp;
  logic                         unused_bus_err;
  od_tcm_req_t                  core_req  [NumTcm];
  od_tcm_rsp_t                  core_rsp  [NumTcm];
  logic                         gen_en;
  int unsigned                  gen_pct;
  int unsigned                  valid_pct;
  int unsigned                  ready_pct;
  int unsigned                  core_mode [NumTcm];
  int unsigned                  core_pct;
  int unsigned                  in_flight;

  od_reset_sync u_rst_sync (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .rst_no (rst_sync_n)
  );

  od_axi_slave #(
    .Cfg        (Cfg),
    .axi_req_t  (od_bus_pkg::od_axi_slv_req_t),
    .axi_resp_t (od_bus_pkg::od_axi_slv_resp_t),
    .tcm_req_t  (od_tcm_req_t),
    .tcm_rsp_t  (od_tcm_rsp_t)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_sync_n),
    .axi_req_i   (axi_req),
    .axi_resp_o  (axi_resp),
    .itcm_req_o  (axi_tcm_req[0]),
    .itcm_rsp_i  (axi_tcm_rsp[0]),
    .xdtcm_req_o (axi_tcm_req[1]),
    .xdtcm_rsp_i (axi_tcm_rsp[1]),
    .ydtcm_req_o (axi_tcm_req[2]),
    .ydtcm_rsp_i (axi_tcm_rsp[2])
  );

  assign dbg_base = (dbg_tcm == 0) ? Cfg.itcm_base : (dbg_tcm == 1) ? Cfg.xdtcm_base :
                    Cfg.ydtcm_base;
  assign dbg_bytes = (dbg_tcm == 0) ? Cfg.itcm_bytes : (dbg_tcm == 1) ? Cfg.xdtcm_bytes :
                     Cfg.ydtcm_bytes;

  // The debugger's TCM accesses share the slave ports as in od_top; its BIU side is idle.
  od_debug_mem #(
    .Cfg       (Cfg),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t),
    .biu_req_t (od_biu_req_t)
  ) u_debug_mem (
    .clk_i            (clk),
    .rst_ni           (rst_sync_n),
    .dbg_req_i        (dbg_req),
    .dbg_rsp_o        (dbg_rsp),
    .axi_tcm_req_i    (axi_tcm_req),
    .axi_tcm_rsp_o    (axi_tcm_rsp),
    .tcm_req_o        (slv_req),
    .tcm_rsp_i        (slv_rsp),
    .core_biu_req_i   ('0),
    .core_biu_rsp_o   (unused_biu_rsp),
    .biu_req_o        (unused_biu_req),
    .biu_rsp_i        ('0),
    .biu_wr_pending_i (1'b0),
    .biu_bus_err_i    (1'b0),
    .bus_err_o        (unused_bus_err)
  );

  od_axi_slave_tb_dbg #(
    .Banks(Cfg.tcm_banks)
  ) u_dbg (
    .clk_i   (clk),
    .rst_ni  (rst_sync_n),
    .en_i    (dbg_en),
    .base_i  (dbg_base),
    .bytes_i (dbg_bytes),
    .bank_i  (0),
    .gap_i   (DbgGap),
    .req_o   (dbg_req),
    .rsp_i   (dbg_rsp),
    .reads_o (dbg_reads)
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.itcm_base),
    .Bytes (Cfg.itcm_bytes),
    .CoreHonoursRefuse (1'b0)
  ) u_itcm (
    .clk_i      (clk),
    .rst_ni     (rst_sync_n),
    .core_req_i (core_req[0]),
    .core_rsp_o (core_rsp[0]),
    // the random requester holds a refused request on gnt: it claims the bank it addresses
    .core_claim_i  (Cfg.tcm_banks'(core_req[0].req) <<
                    ((core_req[0].addr >> 3) & (Cfg.tcm_banks - 1))),
    .core_refuse_o (),
    .core_next_rsp_o (),
    .slv_req_i  (slv_req[0]),
    .slv_rsp_o  (slv_rsp[0]),
    .ecc_o      ()
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.xdtcm_base),
    .Bytes (Cfg.xdtcm_bytes),
    .CoreHonoursRefuse (1'b0)
  ) u_xdtcm (
    .clk_i      (clk),
    .rst_ni     (rst_sync_n),
    .core_req_i (core_req[1]),
    .core_rsp_o (core_rsp[1]),
    // the random requester holds a refused request on gnt: it claims the bank it addresses
    .core_claim_i  (Cfg.tcm_banks'(core_req[1].req) <<
                    ((core_req[1].addr >> 3) & (Cfg.tcm_banks - 1))),
    .core_refuse_o (),
    .core_next_rsp_o (),
    .slv_req_i  (slv_req[1]),
    .slv_rsp_o  (slv_rsp[1]),
    .ecc_o      ()
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.ydtcm_base),
    .Bytes (Cfg.ydtcm_bytes),
    .CoreHonoursRefuse (1'b0)
  ) u_ydtcm (
    .clk_i      (clk),
    .rst_ni     (rst_sync_n),
    .core_req_i (core_req[2]),
    .core_rsp_o (core_rsp[2]),
    // the random requester holds a refused request on gnt: it claims the bank it addresses
    .core_claim_i  (Cfg.tcm_banks'(core_req[2].req) <<
                    ((core_req[2].addr >> 3) & (Cfg.tcm_banks - 1))),
    .core_refuse_o (),
    .core_next_rsp_o (),
    .slv_req_i  (slv_req[2]),
    .slv_rsp_o  (slv_rsp[2]),
    .ecc_o      ()
  );

  od_axi_slave_tb_master u_master (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .gen_en_i    (gen_en),
    .gen_pct_i   (gen_pct),
    .valid_pct_i (valid_pct),
    .ready_pct_i (ready_pct),
    .axi_req_o   (axi_req),
    .axi_resp_i  (axi_resp),
    .in_flight_o (in_flight)
  );

  od_axi_slave_tb_core #(
    .Base  (Cfg.itcm_base),
    .Bytes (Cfg.itcm_bytes),
    .Banks (Cfg.tcm_banks)
  ) u_core_itcm (
    .clk_i     (clk),
    .rst_ni    (rst_sync_n),
    .mode_i    (core_mode[0]),
    .pct_i     (core_pct),
    .bank_i    (0),
    .slv_req_i (slv_req[0]),
    .slv_rsp_i (slv_rsp[0]),
    .req_o     (core_req[0]),
    .rsp_i     (core_rsp[0])
  );

  od_axi_slave_tb_core #(
    .Base  (Cfg.xdtcm_base),
    .Bytes (Cfg.xdtcm_bytes),
    .Banks (Cfg.tcm_banks)
  ) u_core_xdtcm (
    .clk_i     (clk),
    .rst_ni    (rst_sync_n),
    .mode_i    (core_mode[1]),
    .pct_i     (core_pct),
    .bank_i    (0),
    .slv_req_i (slv_req[1]),
    .slv_rsp_i (slv_rsp[1]),
    .req_o     (core_req[1]),
    .rsp_i     (core_rsp[1])
  );

  od_axi_slave_tb_core #(
    .Base  (Cfg.ydtcm_base),
    .Bytes (Cfg.ydtcm_bytes),
    .Banks (Cfg.tcm_banks)
  ) u_core_ydtcm (
    .clk_i     (clk),
    .rst_ni    (rst_sync_n),
    .mode_i    (core_mode[2]),
    .pct_i     (core_pct),
    .bank_i    (0),
    .slv_req_i (slv_req[2]),
    .slv_rsp_i (slv_rsp[2]),
    .req_o     (core_req[2]),
    .rsp_i     (core_rsp[2])
  );

  // ------------------------------------------------------------------------------------------
  // RAM backdoor: 64-bit word idx of TCM t (bank idx % 2, word idx / 2)
  // ------------------------------------------------------------------------------------------
  function automatic logic [63:0] tcm_word(int unsigned t, int unsigned idx);
    int unsigned w;
    w = idx >> 1;
    case (t)
      0: return idx[0] ? u_itcm.gen_bank[1].u_ram.mem_q[w] : u_itcm.gen_bank[0].u_ram.mem_q[w];
      1: return idx[0] ? u_xdtcm.gen_bank[1].u_ram.mem_q[w] : u_xdtcm.gen_bank[0].u_ram.mem_q[w];
      default:
      return idx[0] ? u_ydtcm.gen_bank[1].u_ram.mem_q[w] : u_ydtcm.gen_bank[0].u_ram.mem_q[w];
    endcase
  endfunction

  // Region of address a, or NumTcm outside the TCMs.
  function automatic int unsigned region_of(int unsigned a);
    for (int unsigned t = 0; t < NumTcm; t++) begin
      if ((a >= model.base[t]) && (a - model.base[t] < model.bytes[t])) return t;
    end
    return NumTcm;
  endfunction

  // Copies the RAM bytes in [lo, hi] into the model.
  function automatic void model_from_ram(int unsigned lo, int unsigned hi);
    for (longint unsigned a = 64'(lo & ~7); a <= 64'(hi); a += 8) begin
      int unsigned t;
      logic [63:0] w;
      t = region_of(int'(a));
      if (t != NumTcm) begin
        w = tcm_word(t, (int'(a) - model.base[t]) >> 3);
        for (int unsigned i = 0; i < 8; i++) model.write_byte(int'(a) + i, w[8*i+:8]);
      end
    end
  endfunction

  // Compares every byte of the three TCMs with the model.
  function automatic int unsigned compare_all();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned t = 0; t < NumTcm; t++) begin
      for (int unsigned idx = 0; idx < model.bytes[t] / 8; idx++) begin
        logic [63:0] w;
        logic [63:0] e;
        w = tcm_word(t, idx);
        e = model.read_word(model.base[t] + idx * 8);
        if (w !== e) begin
          if (mismatches < 10) begin
            $display("ERROR: memory %08x: RAM %016x, model %016x", model.base[t] + idx * 8, w, e);
          end
          mismatches++;
        end
      end
    end
    return mismatches;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Directed bursts for the throughput measurements
  // ------------------------------------------------------------------------------------------
  function automatic od_axi_slave_tb_txn incr_burst(bit is_write, int unsigned addr,
                                                    int unsigned beats, int unsigned id);
    od_axi_slave_tb_txn t;
    t = new();
    t.is_write = is_write;
    t.id = id;
    t.addr = addr;
    t.len = beats - 1;
    t.size = 3;
    t.burst = 1;
    od_axi_slave_tb_model::txn_range(t, t.range_lo, t.range_hi);
    for (int unsigned n = 0; n < beats; n++) begin
      t.wdata.push_back({$urandom(), $urandom()});
      t.wstrb.push_back(8'hff);
    end
    return t;
  endfunction

  task automatic wait_done(od_axi_slave_tb_txn t, longint unsigned limit = DrainTimeout);
    longint unsigned start;
    start = 0;
    while (!t.done) begin
      @(posedge clk);
      start++;
      if (start > limit) $fatal(1, "od_axi_slave_tb: timeout waiting for %s", t.sprint());
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Beat wait: cycles from an engine's TCM request to its grant, grant cycle included
  // ------------------------------------------------------------------------------------------
  localparam int unsigned NumEngines = 2;  // 0 the read engine, 1 the write engine
  localparam string EngineName[NumEngines] = '{"read", "write"};
  logic [NumEngines-1:0] eng_req;
  logic [NumEngines-1:0] eng_gnt;
  int unsigned           eng_wait     [NumEngines];
  int unsigned           eng_wait_max [NumEngines] = '{0, 0};

  assign eng_req = {u_dut.wr_req.req, u_dut.rd_req.req};
  assign eng_gnt = {u_dut.wr_gnt, u_dut.rd_gnt};

  always @(posedge clk) begin
    for (int e = 0; e < NumEngines; e++) begin
      if (!rst_sync_n) begin
        eng_wait[e] <= 0;
      end else if (eng_req[e]) begin
        if (eng_wait[e] == BeatWaitBound) begin
          tb_error($sformatf(
                   "%s beat waits more than %0d cycles for its grant", EngineName[e], BeatWaitBound
                   ));
        end
        if (eng_gnt[e]) begin
          if (eng_wait[e] + 1 > eng_wait_max[e]) eng_wait_max[e] = eng_wait[e] + 1;
          eng_wait[e] <= 0;
        end else begin
          eng_wait[e] <= eng_wait[e] + 1;
        end
      end
    end
  end

  // Beats per cycle from the address handshake to the last beat (read) or to B (write),
  // and over the data beats alone.
  task automatic measure(string name, bit is_write, int unsigned mode, real min_rate);
    od_axi_slave_tb_txn t;
    real     rate;
    real     beat_rate;
    core_mode[2] = mode;
    repeat (4) @(posedge clk);
    t = incr_burst(is_write, Cfg.ydtcm_base + 32'h100, 64, 3);
    directed_q.push_back(t);
    wait_done(t);
    rate = 64.0 / real'(t.t_last - t.t_addr + 1);
    beat_rate = 63.0 / real'(t.t_data_last - t.t_first);
    $display("THROUGHPUT %-28s %s 64 beats: %0d cycles address to %s, %.3f beats/cycle;", name,
             is_write ? "write" : "read ", t.t_last - t.t_addr + 1, is_write ? "B" : "last R",
             rate);
    $display("THROUGHPUT %-28s %s %.3f beats/cycle over the data beats", name,
             is_write ? "write" : "read ", beat_rate);
    if (beat_rate < min_rate) begin
      tb_error($sformatf("%s: %.3f beats/cycle, below %.3f", name, beat_rate, min_rate));
    end
    core_mode[2] = 0;
    repeat (4) @(posedge clk);
  endtask

  // ------------------------------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------------------------------
  initial begin
    int unsigned txns;
    int unsigned mismatches;
    longint unsigned waited;
    real starve_rate;
    if (!$value$plusargs("txns=%d", txns)) txns = 4000;
    // The reset falls shortly after time 0, before the first clock edge, so that every
    // asynchronous reset sees an edge whatever the random initial state (the synchronizer
    // starts out of reset for its output to fall too).
    rst_n = 1'b1;
    force u_rst_sync.chain_q = '1;
    #1;
    release u_rst_sync.chain_q;
    #99;
    model = new(Cfg.itcm_base, Cfg.itcm_bytes, Cfg.xdtcm_base, Cfg.xdtcm_bytes, Cfg.ydtcm_base,
                Cfg.ydtcm_bytes);
    rst_n = 1'b0;
    gen_en = 1'b0;
    gen_pct = 40;
    valid_pct = 70;
    ready_pct = 70;
    core_pct = 50;
    dbg_en = 1'b1;
    dbg_tcm = 0;
    for (int t = 0; t < NumTcm; t++) core_mode[t] = 1;
    repeat (5) @(posedge clk);
    model_from_ram(model.base[0], model.base[0] + model.bytes[0] - 1);
    model_from_ram(model.base[1], model.base[1] + model.bytes[1] - 1);
    model_from_ram(model.base[2], model.base[2] + model.bytes[2] - 1);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Random traffic, with the backpressure changed in phases; a reset under traffic halfway.
    gen_en = 1'b1;
    for (int phase = 0; phase < 4; phase++) begin
      longint unsigned target;
      case (phase)
        0: begin
          valid_pct = 70;
          ready_pct = 70;
        end
        1: begin
          valid_pct = 100;
          ready_pct = 30;
        end
        2: begin
          valid_pct = 40;
          ready_pct = 100;
        end
        default: begin
          valid_pct = 100;
          ready_pct = 100;
        end
      endcase
      dbg_tcm = phase % NumTcm;
      target = (reads_done + writes_done) + 64'(txns / 4);
      while (reads_done + writes_done < target) @(posedge clk);
      if (phase == 1 || phase == 2) begin
        repeat ($urandom_range(40)) @(posedge clk);
        $display("reset under traffic: %0d transactions in flight", in_flight);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        gen_en = 1'b0;
        rst_n = 1'b1;
        while (dirty_lo.size() != 0) begin
          model_from_ram(dirty_lo.pop_front(), dirty_hi.pop_front());
        end
        repeat (2) @(posedge clk);
        gen_en = 1'b1;
      end
    end

    // Drain and compare the memories.
    gen_en = 1'b0;
    waited = 0;
    while (in_flight != 0) begin
      @(posedge clk);
      waited++;
      if (waited > DrainTimeout) $fatal(1, "od_axi_slave_tb: drain timeout");
    end
    repeat (10) @(posedge clk);
    mismatches = compare_all();
    $display("random traffic: %0d reads, %0d writes, %0d SLVERR responses, %0d memory mismatches",
             reads_done, writes_done, slverr_seen, mismatches);
    if (mismatches != 0) tb_error("memory content differs from the model");
    for (int b = 0; b < 3; b++) begin
      $display("bursts %s: size 0..3 = %0d %0d %0d %0d",
               (b == 0) ? "FIXED" : (b == 1) ? "INCR " : "WRAP ", cov_burst_size[b][0],
               cov_burst_size[b][1], cov_burst_size[b][2], cov_burst_size[b][3]);
    end
    $display("unaligned starts %0d; AR waited %0d cycles, AW %0d", cov_unaligned, cov_ar_stall,
             cov_aw_stall);
    $display("most in flight after the address handshake: %0d reads, %0d writes", cov_rd_max,
             cov_wr_max);

    // Throughput into Y DTCM.
    dbg_en = 1'b0;
    valid_pct = 100;
    ready_pct = 100;
    for (int t = 0; t < NumTcm; t++) core_mode[t] = 0;
    starve_rate = 1.0 / real'(Cfg.slv_starve_limit + 1);
    measure("no core traffic", 1'b0, 0, 0.9);
    measure("no core traffic", 1'b1, 0, 0.9);
    measure("core on bank 0 every cycle", 1'b0, 2, starve_rate);
    measure("core on bank 0 every cycle", 1'b1, 2, starve_rate);
    measure("core on the slave's bank", 1'b0, 3, starve_rate);
    measure("core on the slave's bank", 1'b1, 3, starve_rate);
    measure("core FIR-like Y word stream", 1'b0, 4, starve_rate);
    measure("core FIR-like Y word stream", 1'b1, 4, starve_rate);

    // A read from Y DTCM and a write to X DTCM at the same time: one beat per cycle each.
    begin
      od_axi_slave_tb_txn rd;
      od_axi_slave_tb_txn wr;
      rd = incr_burst(1'b0, Cfg.ydtcm_base + 32'h400, 64, 5);
      wr = incr_burst(1'b1, Cfg.xdtcm_base + 32'h400, 64, 6);
      directed_q.push_back(rd);
      directed_q.push_back(wr);
      wait_done(rd);
      wait_done(wr);
      $display("THROUGHPUT concurrent read Y and write X, over the data beats: %s",
               $sformatf("read %.3f, write %.3f beats/cycle",
                         63.0 / real'(rd.t_data_last - rd.t_first),
                         63.0 / real'(wr.t_data_last - wr.t_first)));
    end

    // Worst-case beat wait: the core reads Y DTCM bank 0 every cycle, a read and a write burst
    // of 16 FIXED beats each target Y bank 0, and the debugger reads Y bank 0.
    begin
      od_axi_slave_tb_txn rd;
      od_axi_slave_tb_txn wr;
      int unsigned max_before[NumEngines];
      max_before = eng_wait_max;
      eng_wait_max = '{0, 0};
      core_mode[2] = 2;
      dbg_tcm = 2;
      dbg_en = 1'b1;
      repeat (4) @(posedge clk);
      rd = incr_burst(1'b0, Cfg.ydtcm_base + 32'h100, 16, 1);
      wr = incr_burst(1'b1, Cfg.ydtcm_base + 32'h110, 16, 2);
      rd.burst = 0;
      wr.burst = 0;
      od_axi_slave_tb_model::txn_range(rd, rd.range_lo, rd.range_hi);
      od_axi_slave_tb_model::txn_range(wr, wr.range_lo, wr.range_hi);
      directed_q.push_back(rd);
      directed_q.push_back(wr);
      wait_done(rd);
      wait_done(wr);
      dbg_en = 1'b0;
      core_mode[2] = 0;
      repeat (4) @(posedge clk);
      $display("BEAT WAIT worst case on one claimed bank: read %0d, write %0d cycles (bound %0d)",
               eng_wait_max[0], eng_wait_max[1], BeatWaitBound);
      $display("BEAT WAIT random traffic: read %0d, write %0d cycles (bound %0d)", max_before[0],
               max_before[1], BeatWaitBound);
      if (eng_wait_max[0] < 2 * (Cfg.slv_starve_limit + 1)) begin
        tb_error("the worst-case phase did not make a read beat wait behind two accesses");
      end
    end

    // Directed bursts the protocol forbids, inside the X and Y DTCMs, so that a burst the
    // slave processed would change the memory: each must answer SLVERR on every beat (read)
    // or on B after all its W beats (write), and write nothing (final compare).
    begin
      localparam int unsigned NumKinds = 9;
      longint unsigned refused_before;
      refused_before = refused_seen;
      for (int unsigned kind = 0; kind < NumKinds; kind++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          od_axi_slave_tb_txn t;
          t = incr_burst(
              w == 1,
              ((kind % 2 == 1) ? Cfg.xdtcm_base : Cfg.ydtcm_base) + 32'h800,
              4,
              (kind % 8) + 8
          );
          case (kind)
            0: t.addr = t.addr + 32'h800 - 32'h10;  // 4 beats of 8 bytes, 2 in the next page
            1: begin  // WRAP of 3 beats
              t.burst = 2;
              t.len = 2;
            end
            2: t.burst = 3;  // reserved
            3: begin  // WRAP of 12 beats
              t.burst = 2;
              t.len = 11;
            end
            4: begin  // WRAP of 4 beats of 8 bytes from an address aligned to 4 bytes only
              t.burst = 2;
              t.addr = t.addr + 32'h4;
            end
            5: begin  // FIXED of 17 beats
              t.burst = 0;
              t.len = 16;
            end
            6: begin  // FIXED of 256 beats
              t.burst = 0;
              t.len = 255;
            end
            7: t.size = 4;  // INCR of 4 beats of 16 bytes on a 64-bit bus
            default: begin  // WRAP of 4 beats of 128 bytes
              t.burst = 2;
              t.size = 7;
            end
          endcase
          t.wdata.delete();
          t.wstrb.delete();
          for (int unsigned n = 0; n < t.beats(); n++) begin
            t.wdata.push_back({$urandom(), $urandom()});
            t.wstrb.push_back(8'hff);
          end
          od_axi_slave_tb_model::txn_range(t, t.range_lo, t.range_hi);
          if (!od_axi_slave_tb_model::refused(t)) tb_error("directed burst not forbidden");
          directed_q.push_back(t);
          wait_done(t);
        end
      end
      $display("forbidden bursts: %0d directed, %0d in the random traffic, all answered SLVERR",
               refused_seen - refused_before, refused_before);
      if (refused_seen - refused_before != 2 * NumKinds) begin
        tb_error("a directed forbidden burst was not seen");
      end
      if (refused_before == 0) tb_error("no forbidden burst in the random traffic");
    end

    // Reset-release sweep: the master (on rst_n) raises its first VALID after edge 1 (the
    // first the protocol allows) to edge SweepEdges after rst_n rises, while the slave's
    // reset is released two edges later. A write (AW and W together) and a read, in each
    // order, must complete with the right response and data: a handshake the slave took in
    // reset would lose the transaction (timeout).
    for (int unsigned first = 1; first <= SweepEdges; first++) begin
      for (int unsigned order = 0; order < 2; order++) begin
        od_axi_slave_tb_txn wr;
        od_axi_slave_tb_txn rd;
        longint unsigned released;
        @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        released = u_master.cycle;
        repeat (first - 1) @(negedge clk);
        wr = incr_burst(1'b1, Cfg.xdtcm_base + 32'h200 + 32'(32 * (2 * first + order)), 2, 4);
        rd = incr_burst(1'b0, Cfg.ydtcm_base + 32'h200 + 32'(32 * (2 * first + order)), 2, 7);
        if (order == 0) begin
          directed_q.push_back(wr);
          directed_q.push_back(rd);
        end else begin
          directed_q.push_back(rd);
          directed_q.push_back(wr);
        end
        wait_done(wr, SweepTimeout);
        wait_done(rd, SweepTimeout);
        $display("reset-release sweep: %s first, VALID from edge %0d: AW on edge %0d, AR on %0d",
                 (order == 0) ? "write" : "read", first, wr.t_addr - released,
                 rd.t_addr - released);
      end
    end

    repeat (10) @(posedge clk);
    mismatches = compare_all();
    if (mismatches != 0) tb_error("memory content differs from the model after the bursts");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "od_axi_slave_tb: simulation time limit");
  end

endmodule
