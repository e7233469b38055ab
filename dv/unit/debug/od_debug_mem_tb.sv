// od_debug_mem_tb: unit test of od_debug_mem, the debugger's memory-access router.
//
// Around the router: three TCM slave-port models (combinational gnt, refusing at random but at most
// StarveLimit cycles in a row as od_tcm's starvation counter guarantees, read data in the next
// cycle), an AXI-slave requester per TCM (random reads and writes in the upper half of a window of
// each TCM), a BIU data-port model (random gnt, in-order read data after a random latency, posted
// writes with wr_pending and a bus-error pulse per failing B, as the BIU's chapter specifies), a
// core requester on the BIU and a debugger requester that behaves as od_debug_core (request held
// until gnt, then one rvalid; abandoned after DbgTimeout cycles). One byte-accurate memory holds
// every address; an error window on AXI answers errors and a slow window answers after the
// debugger's timeout. The test alternates running phases (core traffic on the BIU) and halted
// phases (debugger accesses to the TCMs, the peripheral region and AXI, started while core reads
// are still outstanding), with the AXI slave always on. Checks, from the router's specification:
// every debugger access answered once with the memory's data or the expected error (peripheral
// region, AXI error window; a failing AXI write by err and not by bus_err_o), a late response of an
// abandoned access never taken as the next one's, TCM and peripheral accesses never delayed by an
// abandoned AXI access, the AXI slave's and the core's data routed to them in order and the AXI
// slave never waiting more than one debugger grant, and bus_err_o pulsing for each of the core's
// failing writes. Prints "debug_mem: N checks, M mismatches" and PASS. CfgSel: 0 npu-control, 1
// sensor-hub. Plusargs: +rounds=N (default 40).
module od_debug_mem_tb #(
  parameter int CfgSel = 0
);
  timeunit 1ps; timeprecision 1ps;

  import od_pkg::*;

  localparam od_cfg_t Cfg = (CfgSel == 1) ? OD_CFG_SENSOR_HUB : OD_CFG_NPU_CONTROL;
  localparam int unsigned NumTcm = 3;
  localparam int unsigned HalfPs = 1250;
  localparam int unsigned StarveLimit = 8;
  localparam int unsigned DbgTimeout = 60;  // debugger cycles from request to abandon
  localparam int unsigned SlowLatency = 120;  // BIU latency in the slow window
  localparam int unsigned AxiWaitMax = 2 * StarveLimit + 4;
  localparam logic [31:0] AxiMemBase = 32'h9000_0000;  // AXI memory window of the debugger
  localparam logic [31:0] AxiErrBase = 32'h9000_1000;  // answers SLVERR
  localparam logic [31:0] AxiSlowBase = 32'h9000_2000;  // answers after the debugger gives up
  localparam logic [31:0] CoreBase = 32'h9000_8000;  // the core's window
  localparam logic [31:0] CoreErrBase = 32'h9000_9000;  // the core's failing window
  localparam longint unsigned MinChecks = 5000;

  if (CfgSel != 0 && CfgSel != 1) begin : gen_check_cfg_sel
    $fatal(1, "od_debug_mem_tb: CfgSel must be 0 (npu-control) or 1 (sensor-hub)");
  end

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HalfPs) clk = ~clk;
  end

  od_tcm_req_t dbg_req;
  od_tcm_rsp_t dbg_rsp;
  od_tcm_req_t axi_req    [NumTcm];
  od_tcm_rsp_t axi_rsp    [NumTcm];
  od_tcm_req_t tcm_req    [NumTcm];
  od_tcm_rsp_t tcm_rsp    [NumTcm];
  od_biu_req_t core_req;
  od_tcm_rsp_t core_rsp;
  od_biu_req_t biu_req;
  od_tcm_rsp_t biu_rsp;
  logic        wr_pending;
  logic        biu_bus_err;
  logic        bus_err;

  od_debug_mem #(
    .Cfg       (Cfg),
    .tcm_req_t (od_tcm_req_t),
    .tcm_rsp_t (od_tcm_rsp_t),
    .biu_req_t (od_biu_req_t)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .dbg_req_i        (dbg_req),
    .dbg_rsp_o        (dbg_rsp),
    .axi_tcm_req_i    (axi_req),
    .axi_tcm_rsp_o    (axi_rsp),
    .tcm_req_o        (tcm_req),
    .tcm_rsp_i        (tcm_rsp),
    .core_biu_req_i   (core_req),
    .core_biu_rsp_o   (core_rsp),
    .biu_req_o        (biu_req),
    .biu_rsp_i        (biu_rsp),
    .biu_wr_pending_i (wr_pending),
    .biu_bus_err_i    (biu_bus_err),
    .bus_err_o        (bus_err)
  );

  // ------------------------------------------------------------------------------------------
  // Memory and checks
  // ------------------------------------------------------------------------------------------
  logic [7:0] mem[logic [31:0]];
  longint unsigned checks = 0;
  longint unsigned mismatches = 0;

  function automatic logic [7:0] mem_byte(logic [31:0] a);
    if (mem.exists(a)) return mem[a];
    return 8'(a * 32'h9E37_79B1 >> 11);
  endfunction

  function automatic logic [63:0] read64(logic [31:0] a);
    logic [63:0] w;
    for (int unsigned i = 0; i < 8; i++) w[8*i+:8] = mem_byte({a[31:3], 3'(i)});
    return w;
  endfunction

  function automatic void write64(logic [31:0] a, logic [63:0] d, logic [7:0] be);
    for (int unsigned i = 0; i < 8; i++) begin
      if (be[i]) mem[{a[31:3], 3'(i)}] = d[8*i+:8];
    end
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      mismatches++;
      $display("MISMATCH %0t: %s", $time, msg);
      if (mismatches >= 20) $fatal(1, "debug_mem: FAIL (too many mismatches)");
    end
  endfunction

  function automatic bit in_win(logic [31:0] a, logic [31:0] base);
    return (a >= base) && (a < base + 32'h1000);
  endfunction

  function automatic logic [31:0] tcm_base(int unsigned t);
    return (t == 0) ? Cfg.itcm_base : (t == 1) ? Cfg.xdtcm_base : Cfg.ydtcm_base;
  endfunction

  // ------------------------------------------------------------------------------------------
  // TCM slave ports: random refusals, at most StarveLimit in a row; read data next cycle
  // ------------------------------------------------------------------------------------------
  logic        tcm_willing [NumTcm];
  int unsigned tcm_refused [NumTcm];
  logic        tcm_rv_q    [NumTcm];
  logic [63:0] tcm_rd_q    [NumTcm];

  for (genvar t = 0; t < NumTcm; t++) begin : gen_tcm
    always_comb begin
      tcm_rsp[t] = '0;
      tcm_rsp[t].gnt = tcm_req[t].req && tcm_willing[t];
      tcm_rsp[t].rvalid = tcm_rv_q[t];
      tcm_rsp[t].rdata = tcm_rd_q[t];
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tcm_willing[t] <= 1'b1;
        tcm_refused[t] = 0;
        tcm_rv_q[t] <= 1'b0;
      end else begin
        tcm_rv_q[t] <= tcm_rsp[t].gnt && !tcm_req[t].we;
        if (tcm_rsp[t].gnt) begin
          check(od_in_region(tcm_req[t].addr, tcm_base(t), 32'h1000), $sformatf(
                "TCM %0d request for %h", t, tcm_req[t].addr));
          if (tcm_req[t].we) write64(tcm_req[t].addr, tcm_req[t].wdata, tcm_req[t].be);
          else tcm_rd_q[t] <= read64(tcm_req[t].addr);
        end
        tcm_refused[t] = (tcm_req[t].req && !tcm_rsp[t].gnt) ? tcm_refused[t] + 1 : 0;
        tcm_willing[t] <= (tcm_refused[t] >= StarveLimit) || ($urandom_range(99) < 60);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // AXI slave requesters: one per TCM, held until gnt, data expected in the next cycle
  // ------------------------------------------------------------------------------------------
  logic        axi_en;
  logic        axi_exp_q  [NumTcm];
  logic [63:0] axi_data_q [NumTcm];
  int unsigned axi_wait   [NumTcm];
  longint unsigned axi_beats = 0;

  for (genvar t = 0; t < NumTcm; t++) begin : gen_axi
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        axi_req[t] <= '0;
        axi_exp_q[t] <= 1'b0;
        axi_wait[t] = 0;
      end else begin
        check(axi_rsp[t].rvalid == axi_exp_q[t], $sformatf(
              "AXI slave port %0d rvalid %0b, expected %0b", t, axi_rsp[t].rvalid, axi_exp_q[t]));
        if (axi_exp_q[t] && axi_rsp[t].rvalid) begin
          check(axi_rsp[t].rdata == axi_data_q[t], $sformatf(
                "AXI slave port %0d data %h, expected %h", t, axi_rsp[t].rdata, axi_data_q[t]));
        end
        axi_exp_q[t] <= axi_rsp[t].gnt && !axi_req[t].we;
        if (axi_rsp[t].gnt) begin
          axi_data_q[t] <= read64(axi_req[t].addr);
          axi_beats++;
        end
        if (axi_req[t].req && !axi_rsp[t].gnt) begin
          axi_wait[t]++;
          check(axi_wait[t] <= AxiWaitMax, $sformatf(
                "AXI slave port %0d waits %0d cycles", t, axi_wait[t]));
        end else begin
          axi_wait[t] = 0;
        end
        if (!axi_req[t].req || axi_rsp[t].gnt) begin
          od_tcm_req_t r;
          r = '0;
          r.req = axi_en && ($urandom_range(99) < 50);
          r.we = 1'($urandom_range(1));
          r.addr = tcm_base(t) + 32'h800 + 32'(8 * $urandom_range(63));
          r.wdata = {$urandom(), $urandom()};
          r.be = 8'($urandom());
          axi_req[t] <= r;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // BIU data port: in-order reads, posted writes, wr_pending and the bus-error pulse
  // ------------------------------------------------------------------------------------------
  typedef struct {
    longint      due;
    logic [63:0] data;
    logic        err;
    bit          core;
  } biu_rsp_t;

  biu_rsp_t    rd_q[$];
  biu_rsp_t    b_q[$];
  logic        biu_willing;
  logic        biu_rv_q;
  logic [63:0] biu_rd_q;
  logic        biu_rerr_q;
  int unsigned wr_cnt;
  logic        exp_bus_err_q;
  longint      cycle = 0;
  longint unsigned core_err_events = 0;

  // The BIU grants a read only with no write outstanding and a free read credit, a write only
  // with no read outstanding and a free write credit.
  always_comb begin
    biu_rsp = '0;
    biu_rsp.gnt = biu_req.req && biu_willing &&
                  (biu_req.we ? ((rd_q.size() == 0) && (wr_cnt < Cfg.axi_max_writes)) :
                                ((wr_cnt == 0) && (rd_q.size() < Cfg.axi_max_reads)));
    biu_rsp.rvalid = biu_rv_q;
    biu_rsp.rdata = biu_rd_q;
    biu_rsp.err = biu_rerr_q;
  end

  function automatic int unsigned latency(logic [31:0] a);
    if (in_win(a, AxiSlowBase)) return SlowLatency;
    return $urandom_range(10, 1);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q.delete();
      b_q.delete();
      biu_willing <= 1'b0;
      biu_rv_q <= 1'b0;
      biu_rerr_q <= 1'b0;
      wr_cnt = 0;
      wr_pending <= 1'b0;
      biu_bus_err <= 1'b0;
      exp_bus_err_q <= 1'b0;
    end else begin
      biu_rsp_t e;
      bit       b_err;
      bit       b_core;
      cycle++;
      check(bus_err == exp_bus_err_q, $sformatf(
            "bus_err_o %0b, expected %0b", bus_err, exp_bus_err_q));
      if (biu_rsp.gnt) begin
        e.err = in_win(biu_req.addr, AxiErrBase) || in_win(biu_req.addr, CoreErrBase);
        e.due = cycle + longint'(latency(biu_req.addr));
        e.core = core_req.req;
        e.data = read64(biu_req.addr);
        check(biu_req.priv_m, "BIU request not in machine mode");
        if (biu_req.we) begin
          if (!e.err) write64(biu_req.addr, biu_req.wdata, biu_req.be);
          b_q.push_back(e);
          wr_cnt++;
        end else begin
          rd_q.push_back(e);
        end
      end
      biu_rv_q <= 1'b0;
      if ((rd_q.size() != 0) && (rd_q[0].due <= cycle)) begin
        e = rd_q.pop_front();
        biu_rv_q <= 1'b1;
        biu_rd_q <= e.data;
        biu_rerr_q <= e.err;
      end
      b_err = 1'b0;
      b_core = 1'b0;
      if ((b_q.size() != 0) && (b_q[0].due <= cycle)) begin
        e = b_q.pop_front();
        wr_cnt--;
        b_err = e.err;
        b_core = e.core;
        if (e.err && e.core) core_err_events++;
      end
      wr_pending <= (wr_cnt != 0);
      biu_bus_err <= b_err;
      exp_bus_err_q <= b_err && b_core;
      biu_willing <= ($urandom_range(99) < 60);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Core requester on the BIU: reads and writes of its own window while running
  // ------------------------------------------------------------------------------------------
  logic        core_en;
  logic [63:0] core_exp_q[$];
  int unsigned core_reads_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_req <= '0;
      core_exp_q.delete();
    end else begin
      if (core_rsp.rvalid) begin
        if (core_exp_q.size() == 0) begin
          check(0, "core rvalid with no core read outstanding");
        end else begin
          logic [63:0] e;
          e = core_exp_q.pop_front();
          check(core_rsp.rdata == e, $sformatf("core read data %h, expected %h", core_rsp.rdata, e
                ));
        end
      end
      if (core_rsp.gnt && !core_req.we) core_exp_q.push_back(read64(core_req.addr));
      if (!core_req.req || core_rsp.gnt) begin
        od_biu_req_t r;
        r = '0;
        r.req = core_en && ($urandom_range(99) < 40);
        r.we = 1'($urandom_range(1));
        r.addr = (($urandom_range(99) < 20) ? CoreErrBase : CoreBase) +
                 32'(8 * $urandom_range(31));
        r.wdata = {$urandom(), $urandom()};
        r.be = 8'hFF;
        r.priv_m = 1'b1;
        core_req <= r;
      end
    end
  end

  assign core_reads_open = core_exp_q.size();

  // ------------------------------------------------------------------------------------------
  // Debugger: one access at a time, as od_debug_core makes them
  // ------------------------------------------------------------------------------------------
  longint      stale_until = 0;  // an abandoned AXI access may still be answered before this
  longint unsigned dbg_behind = 0;  // TCM or peripheral accesses made while one was stale
  longint unsigned dbg_axi_behind = 0;  // AXI accesses that timed out behind a stale one
  bit          dbg_waiting;
  logic [31:0] dbg_exp_word;
  bit          dbg_exp_err;
  bit          dbg_got;
  longint unsigned dbg_done = 0;
  longint unsigned dbg_abandoned = 0;
  longint unsigned dbg_errs = 0;
  longint unsigned dbg_stale = 0;
  longint unsigned dbg_kinds[6];
  longint unsigned cov_core_open = 0;  // halted phases begun with core reads outstanding

  // Responses outside an access the debugger waits for belong to an abandoned one.
  always @(posedge clk) begin
    // Before the next access starts, the router cannot know the access was abandoned: its
    // late response may show while the debugger waits for nothing (od_debug_core ignores it);
    // once the next access has started it is dropped (the data checks below catch it).
    if (rst_n && dbg_rsp.rvalid && !dbg_waiting) dbg_stale++;
    if (rst_n && dbg_rsp.rvalid && dbg_waiting) begin
      dbg_got = 1'b1;
      check(dbg_rsp.err == dbg_exp_err, $sformatf(
            "debugger err %0b, expected %0b at %h", dbg_rsp.err, dbg_exp_err, dbg_req.addr));
      if (!dbg_exp_err && !dbg_req.we) begin
        check((dbg_req.addr[2] ? dbg_rsp.rdata[63:32] : dbg_rsp.rdata[31:0]) == dbg_exp_word,
              $sformatf(
              "debugger read %h: %h, expected %h", dbg_req.addr, dbg_rsp.rdata, dbg_exp_word));
      end
    end
  end

  // Kinds: 0 a TCM word, 1 the peripheral region, 2 AXI memory, 3 the AXI error window,
  // 4 the slow window (abandoned after the grant), 5 an AXI word read back after a write.
  task automatic dbg_access(int unsigned kind, bit we, logic [31:0] addr);
    int unsigned waited;
    bit          granted;
    bit          behind;
    logic [31:0] wdata;
    wdata = $urandom();
    behind = (cycle < stale_until);
    if (behind && (kind <= 1)) dbg_behind++;
    @(negedge clk);
    dbg_req = '0;
    dbg_req.req = 1'b1;
    dbg_req.we = we;
    dbg_req.addr = addr;
    dbg_req.wdata = {wdata, wdata};
    dbg_req.be = addr[2] ? 8'hF0 : 8'h0F;
    dbg_kinds[kind]++;
    granted = 0;
    waited = 0;
    while (!granted && waited < DbgTimeout) begin
      @(posedge clk);
      waited++;
      if (dbg_rsp.gnt) begin
        granted = 1;
        dbg_exp_err = (kind == 1) || (kind == 3);
        dbg_exp_word = addr[2] ? read64(addr)[63:32] : read64(addr)[31:0];
        dbg_got = 0;
        dbg_waiting = 1;
      end
    end
    @(negedge clk);
    dbg_req.req = 1'b0;
    if (!granted) begin
      dbg_abandoned++;
      return;
    end
    while (!dbg_got && waited < DbgTimeout) begin
      @(posedge clk);
      #1;
      waited++;
    end
    dbg_waiting = 0;
    if (!dbg_got) begin
      // the slow window, or an AXI access the in-order BIU holds behind an abandoned one
      bit may_time_out;
      may_time_out = (kind == 4) || (behind && kind >= 2);
      check(may_time_out, $sformatf("debugger access to %h not answered", addr));
      if (kind != 4) dbg_axi_behind++;
      stale_until = cycle + longint'(SlowLatency) + 20;
      dbg_abandoned++;
      return;
    end
    check(kind != 4, $sformatf("slow access to %h answered before the timeout", addr));
    if (dbg_exp_err) dbg_errs++;
    dbg_done++;
  endtask

  task automatic dbg_random();
    int unsigned kind;
    logic [31:0] addr;
    bit          we;
    kind = $urandom_range(99);
    kind = (kind < 40) ? 0 : (kind < 48) ? 1 : (kind < 78) ? 2 : (kind < 90) ? 3 : (kind < 95) ?
        4 : 5;
    we = 1'($urandom_range(1));
    case (kind)
      0: addr = tcm_base($urandom_range(NumTcm - 1)) + 32'(4 * $urandom_range(255));
      1: addr = Cfg.periph_base + 32'(4 * $urandom_range(255));
      3: addr = AxiErrBase + 32'(4 * $urandom_range(63));
      4: addr = AxiSlowBase + 32'(4 * $urandom_range(63));
      default: addr = AxiMemBase + 32'(4 * $urandom_range(63));
    endcase
    if (kind == 5) begin
      dbg_access(2, 1'b1, addr);
      dbg_access(5, 1'b0, addr);
    end else begin
      dbg_access(kind, we, addr);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Sequence
  // ------------------------------------------------------------------------------------------
  initial begin
    int unsigned rounds;
    bit          goals_ok;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    dbg_req = '0;
    dbg_waiting = 0;
    axi_en = 1'b0;
    core_en = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #(HalfPs / 2);
    rst_n = 1'b1;
    axi_en = 1'b1;
    for (int unsigned r = 0; r < rounds; r++) begin
      // running: the core's traffic on the BIU
      core_en = 1'b1;
      repeat ($urandom_range(300, 50)) @(posedge clk);
      // halted: the core stops issuing; its reads may still be outstanding
      core_en = 1'b0;
      repeat ($urandom_range(3)) @(posedge clk);
      if (core_reads_open != 0) cov_core_open++;
      repeat ($urandom_range(40, 10)) dbg_random();
      repeat (SlowLatency + 20) @(posedge clk);
    end
    axi_en = 1'b0;
    repeat (SlowLatency + 40) @(posedge clk);
    $display("debug_mem: debugger accesses %0d answered (%0d errors), %0d abandoned, %0d late",
             dbg_done, dbg_errs, dbg_abandoned, dbg_stale);
    $display("debug_mem: %0d TCM or peripheral accesses behind an abandoned AXI access, %s",
             dbg_behind, $sformatf("%0d AXI accesses timed out behind one", dbg_axi_behind));
    $display("debug_mem: kinds TCM %0d, peripheral %0d, AXI %0d, AXI error %0d, slow %0d, %s",
             dbg_kinds[0], dbg_kinds[1], dbg_kinds[2], dbg_kinds[3], dbg_kinds[4],
             $sformatf("read-back %0d", dbg_kinds[5]));
    $display("debug_mem: %0d AXI slave TCM accesses, %0d core bus-error events, %s", axi_beats,
             core_err_events, $sformatf("%0d halts with core reads open", cov_core_open));
    goals_ok = (dbg_behind > 0) && (core_err_events > 0) && (dbg_kinds[5] > 0) &&
               (dbg_errs > 0) && (cov_core_open > 0);
    $display("debug_mem: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $fatal(1, "debug_mem: FAIL (mismatches)");
    if (checks < MinChecks) $fatal(1, "debug_mem: FAIL (fewer than %0d checks)", MinChecks);
    if (!goals_ok) $fatal(1, "debug_mem: FAIL (a coverage goal was not reached)");
    $display("debug_mem: PASS");
    $finish;
  end

endmodule
