// od_icache_tb: unit testbench of the instruction cache (od_icache), self-checking in every
// cycle against od_icache_model, which was written from the specification.
//
// Each cycle (inputs at the falling edge, checks 1 ns later) the fetch side follows the fetch
// unit's contract: F1 wants a word unless F2 waits for its data; the stream is sequential with
// random redirects (flush_i and a new F1 word in one cycle) over a pool of lines in few sets
// with more tags than ways, some device words and some lines whose beats fail. The BIU model
// grants and returns beats with random delays. Checked: every burst request against the
// model's refill, every F2 word's data, error and parity flag, a hit presented in the cycle
// after its take (the ITCM's timing), the line state through the debug read port, and the
// counters. Phases: miss and hit timing at a fixed latency; random traffic with stores and
// invalidates (FENCE.I, all, by address, by set and way), lock-on-fill, unlock-all and data
// parity errors injected into the RAM model; a preload that locks lines, random thrash, then
// a fetch of the locked lines (they must hit); a debug dump of every pool line, twice.
// Plusargs: +CYCLES=n random cycles (default 20000). Parameter CfgSel: 0 npu-control, 1
// sensor-hub (no cache: the run stops with an error). Prints "icache: N checks, M mismatches"
// and fails on a mismatch or too few checks.
`timescale 1ns / 1ps
module od_icache_tb
  import od_pkg::*;
  import od_icache_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;

  if (Cfg.icache_bytes == 0) begin : gen_none
    initial begin
      $fatal(1, "icache: this configuration has no instruction cache");
    end
  end else begin : gen_tb
    localparam int unsigned Sets = Cfg.icache_bytes / 64;
    localparam int unsigned IdxW = od_clog2(Sets);
    localparam int unsigned TagW = 32 - 5 - IdxW;
    localparam int unsigned PoolSets = 6;
    localparam int unsigned PoolTags = 5;
    localparam logic [31:0] MemBase = 32'h8000_0000;
    localparam logic [31:0] DevBase = 32'h4000_0000;
    localparam int unsigned Lat = 6;

    typedef od_icache_model#(Sets)::expect_t expect_t;

    logic                     clk;
    logic                     rst_n;
    logic                     flush;
    logic                     f1_want;
    logic              [31:3] f1_line;
    logic                     f1_take;
    logic                     f2_ready;
    logic                     f2_present;
    logic              [63:0] f2_data;
    logic                     f2_err;
    logic                     f2_perr;
    logic                     f2_consume;
    logic                     fence_i;
    logic                     csr_we;
    logic              [11:0] csr_addr;
    logic              [31:0] csr_wdata;
    logic              [31:0] csr_rdata;
    od_icache_rd_req_t        biu_req;
    od_icache_rd_rsp_t        biu_rsp;
    logic                     ev_hit;
    logic                     ev_miss;
    logic                     ev_refill;

    od_icache #(
      .Cfg(Cfg)
    ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush),
      .f1_want_i   (f1_want),
      .f1_line_i   (f1_line),
      .f1_priv_m_i (1'b1),
      .f1_take_o   (f1_take),
      .f2_ready_o  (f2_ready),
      .f2_present_o(f2_present),
      .f2_data_o   (f2_data),
      .f2_err_o    (f2_err),
      .f2_perr_o   (f2_perr),
      .f2_consume_i(f2_consume),
      .fence_i_i   (fence_i),
      .csr_we_i    (csr_we),
      .csr_addr_i  (csr_addr),
      .csr_wdata_i (csr_wdata),
      .csr_rdata_o (csr_rdata),
      .biu_req_o   (biu_req),
      .biu_rsp_i   (biu_rsp),
      .ev_hit_o    (ev_hit),
      .ev_miss_o   (ev_miss),
      .ev_refill_o (ev_refill)
    );

    od_icache_model #(Sets) model;
    od_icache_tb_mem        mem;
    int unsigned            set_pool       [PoolSets];
    longint                 cycle;
    int unsigned            checks;
    int unsigned            mismatches;
    // the testbench's F2 slot
    bit                     slot_valid;
    bit                     slot_first;    // first F2 cycle of the slot
    bit              [31:3] slot_line;
    expect_t                slot_e;
    bit              [31:3] pc;            // next sequential F1 word
    // stimulus of the current cycle
    bit                     quiet;         // no fetch
    bit                     fetch_only;    // fetch, no random register writes
    int unsigned            redirect_pct;
    int unsigned            op_pct;
    bit                     preloading;
    // a directed fetch list (locked-line and timing phases)
    bit              [31:3] list          [$];
    // a register write for the next step
    bit                     ext_we;
    int unsigned            n_perr;
    int unsigned            n_tperr;
    // a tag bit to invert half a nanosecond after this falling edge
    bit                     inj_tag;
    int unsigned            inj_set;
    int unsigned            inj_way;
    int unsigned            inj_bit;
    int unsigned            n_burst;
    bit              [11:0] ext_addr;
    bit              [31:0] ext_wdata;

    initial begin
      clk = 1'b0;
      forever #5 clk = !clk;
    end

    function automatic bit [31:3] pool_word();
      int unsigned r = $urandom % 100;
      bit [31:0] a;
      if (r < 3) begin
        a = DevBase + 32'(($urandom % 64) * 8);
        return a[31:3];
      end
      a = MemBase + 32'(set_pool[$urandom % PoolSets] * 32) +
          32'(($urandom % PoolTags) * (Sets * 32)) + 32'(($urandom % 4) * 8);
      return a[31:3];
    endfunction

    function automatic bit [31:5] pool_line();
      bit [31:3] w;
      do w = pool_word(); while (od_axi_device(w[31:29]));
      return w[31:5];
    endfunction

    task automatic fail(string msg);
      mismatches++;
      $display("icache tb: cycle %0d: %s", cycle, msg);
    endtask

    // A register write in the next step.
    function automatic void csr_next(bit [11:0] a, bit [31:0] d);
      ext_we = 1'b1;
      ext_addr = a;
      ext_wdata = d;
    endfunction

    // Drive one register write in this cycle; step tells the model (end of the cycle).
    function automatic void csr_write(bit [11:0] a, bit [31:0] d);
      csr_we = 1'b1;
      csr_addr = a;
      csr_wdata = d;
    endfunction

    function automatic void model_csr(bit [11:0] a, bit [31:0] d);
      case (a)
        12'h7C5: begin
          if (d[8]) model.fence_i();
          if (d[9]) model.unlock_all();
          model.write_ctl(d[0], 32'(d[1]));
        end
        12'h7C6: model.inv_addr(d);
        12'h7C7: model.inv_set_way(32'(d[IdxW+4:5]), 32'(d[0]));
        12'h7C9: begin
          model.preload_begin(model.pl_start, d[31:5]);
        end
        12'h7C8: model.pl_start = d[31:5];
        default: ;
      endcase
    endfunction

    // A random maintenance operation or store for this cycle.
    function automatic void random_op();
      int unsigned r = $urandom % 100;
      bit [31:5] l = pool_line();
      if (r < 25) begin
        // a store to a line, then its invalidate in the same cycle
        mem.store(l);
        case ($urandom % 4)
          0: fence_i = 1'b1;
          1: csr_write(12'h7C5, {22'd0, 1'b0, 1'b1, 6'd0, model.ctl_way[0], model.lockfill});
          2: csr_write(12'h7C6, {l, 5'd0});
          default: begin
            // both ways of the set hold it or neither: invalidate the way that holds it
            int w = model.find(l);
            csr_write(12'h7C7, {l, 4'd0, 1'(w < 0 ? $urandom % 2 : w)});
          end
        endcase
      end else if (r < 45) begin
        csr_write(12'h7C6, {l, 5'd0});
      end else if (r < 60) begin
        csr_write(12'h7C7, {l, 4'd0, 1'($urandom % 2)});
      end else if (r < 80) begin
        csr_write(12'h7C5, {30'd0, 1'($urandom % 2), 1'(($urandom % 4) == 0)});
      end else if (r < 85) begin
        csr_write(12'h7C5, {22'd0, 1'b1, 7'd0, model.ctl_way[0], model.lockfill});
      end else if (r < 90) begin
        fence_i = 1'b1;
      end else if (r < 95) begin
        // a parity error in a valid line's tag (inverted by gen_tag_inj in this cycle)
        int unsigned s = set_pool[$urandom % PoolSets];
        int unsigned w = $urandom % 2;
        if (model.valid[s][w] && !model.tperr[s][w]) begin
          inj_tag = 1'b1;
          inj_set = s;
          inj_way = w;
          inj_bit = $urandom % (TagW + 1);
          model.corrupt_tag(s, w);
          n_tperr++;
        end
      end else begin
        // a parity error in a valid line's word
        int unsigned s = set_pool[$urandom % PoolSets];
        int unsigned w = $urandom % 2;
        int unsigned lane = $urandom % 8;
        if (model.valid[s][w]) begin
          if (w == 0) od_icache_tb.gen_tb.dut.gen_data[0].u_ram.check_q[s][lane] ^= 1'b1;
          else od_icache_tb.gen_tb.dut.gen_data[1].u_ram.check_q[s][lane] ^= 1'b1;
          model.corrupt(s, w, lane / 2);
        end
      end
    endfunction

    // One cycle: inputs at the falling edge, model and checks after they settle.
    task automatic step();
      bit [63:0] bd;
      bit be;
      bit bl;
      bit bv;
      bit gnt;
      bit f2_wait;
      expect_t e_new;
      @(negedge clk);
      cycle++;
      csr_we    = ext_we;
      csr_addr  = ext_we ? ext_addr : 12'h7CA;
      csr_wdata = ext_we ? ext_wdata : '0;
      ext_we    = 1'b0;
      fence_i   = 1'b0;
      flush     = 1'b0;
      f2_wait   = slot_valid && !f2_ready;
      // F1
      if (!quiet && (list.size() > 0)) begin
        if (!f2_wait) begin
          flush = 1'b1;
          f1_line = list[0];
          f1_want = 1'b1;
        end else begin
          f1_want = 1'b0;
        end
      end else if (!quiet && (($urandom % 100) < redirect_pct)) begin
        flush = 1'b1;
        f1_line = pool_word();
        f1_want = 1'b1;
      end else begin
        f1_line = pc;
        f1_want = !quiet && !f2_wait && (($urandom % 8) != 0);
      end
      if (!quiet && !fetch_only && !csr_we && (($urandom % 100) < op_pct)) random_op();
      // BIU
      bv = mem.beat(cycle, bd, be, bl);
      gnt = mem.grant(biu_req.req);
      biu_rsp        = '0;
      biu_rsp.gnt    = gnt;
      biu_rsp.rvalid = bv;
      biu_rsp.rdata  = bv ? bd : 64'hx;
      biu_rsp.err    = bv && be;
      biu_rsp.last   = bv && bl;
      #1;
      f2_consume = f2_present && !flush;
      // model, in the specification's order within the cycle
      if (flush) model.drop_f2();
      model.cycle_start(cycle);
      if (gnt) begin
        if (preloading) model.preload_request(biu_req.addr, 32'(biu_req.len));
        else model.request(biu_req.addr, 32'(biu_req.len), biu_req.device);
        mem.push(biu_req.addr, 32'(biu_req.len), cycle);
        n_burst++;
        checks++;
      end
      if (f1_take) begin
        if (!f1_want) fail("take without want");
        e_new = model.lookup(f1_line);
      end
      if (bv) model.beat(bd, be, bl);
      // F2 word of the slot
      if (f2_present && !slot_valid) fail("F2 word presented with no lookup");
      if (slot_valid && slot_first && (slot_e.kind == model.K_HIT) && !f2_ready)
        fail($sformatf("%h: hit not ready in the cycle after its lookup", {slot_line, 3'b0}));
      if (slot_valid && f2_present) begin
        model.check_f2(slot_e, slot_line, f2_data, f2_err, f2_perr);
        if (f2_perr) begin
          model.parity_error(slot_line[31:5]);
          n_perr++;
        end
        checks++;
      end
      // register writes and FENCE.I at the end of the cycle
      if (fence_i) model.fence_i();
      if (csr_we) model_csr(csr_addr, csr_wdata);
      // slot
      if (f1_take) begin
        slot_valid = 1;
        slot_first = 1;
        slot_line  = f1_line;
        slot_e     = e_new;
        pc         = f1_line + 1;
        if (list.size() > 0) void'(list.pop_front());
        // stay inside the pool's lines: wrap at the end of a line pair
        if (pc[4:3] == 0 && (($urandom % 2) == 0)) pc = pool_word();
      end else begin
        slot_first = 0;
        if (flush || f2_consume) slot_valid = 0;
      end
      if (model.errors != 0) begin
        mismatches += model.errors;
        model.errors = 0;
      end
    endtask

    task automatic wait_idle();
      int unsigned n = 0;
      quiet = 1;
      while ((n < 4) || !mem.idle() || od_icache_tb.gen_tb.dut.fill_active_q) begin
        step();
        n = (mem.idle() && !slot_valid) ? n + 1 : 0;
        if (cycle > 10_000_000) $fatal(1, "icache tb: no idle");
      end
    endtask

    task automatic read_csr(bit [11:0] a, output bit [31:0] d);
      @(negedge clk);
      csr_we = 1'b0;
      fence_i = 1'b0;
      flush = 1'b0;
      f1_want = 1'b0;
      biu_rsp = '0;
      csr_addr = a;
      #1;
      d = csr_rdata;
    endtask

    // Debug dump of every pool line: tag word of both ways, two data words.
    task automatic debug_dump();
      bit [31:0] d;
      for (int unsigned i = 0; i < PoolSets; i++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          int unsigned s = set_pool[i];
          for (int unsigned k = 0; k < 3; k++) begin
            int unsigned wd = (k == 0) ? 0 : $urandom % 8;
            bit [31:0] sel = {k == 0, 31'(s) << 5 | 31'(wd) << 2 | 31'(w)};
            quiet = 1;
            @(negedge clk);
            csr_we = 1'b1;
            csr_addr = 12'h7CE;
            csr_wdata = sel;
            #1;
            @(negedge clk);
            csr_we = 1'b0;
            do read_csr(12'h7CA, d); while (d[4]);
            read_csr(12'h7CF, d);
            checks++;
            if (k == 0) begin
              if ((d[31] != model.valid[s][w]) || (d[30] != model.lock[s][w]) ||
                  (d[29] != 1'(model.lru[s])) ||
                  (model.valid[s][w] && !model.tperr[s][w] &&
                   (d[TagW-1:0] != TagW'(model.tag[s][w]))))
                fail($sformatf(
                     "debug tag set %0d way %0d: %h, model v%0d l%0d lru%0d tag %h",
                     s,
                     w,
                     d,
                     model.valid[s][w],
                     model.lock[s][w],
                     model.lru[s],
                     model.tag[s][w]
                     ));
            end else if (model.valid[s][w] && !model.perr[s][w][wd/2]) begin
              bit [63:0] x = model.data[s][w][wd/2];
              if (d != x[(wd%2)*32+:32])
                fail($sformatf(
                     "debug data set %0d way %0d word %0d: %h, model %h",
                     s,
                     w,
                     wd,
                     d,
                     x[(wd%2)*32+:32]
                     ));
            end
          end
        end
      end
      csr_we = 1'b0;
    endtask

    task automatic run_cycles(int unsigned n);
      quiet = 0;
      for (int unsigned i = 0; i < n; i++) step();
    endtask

    // Fetch a list of words, one lookup each, as redirects.
    task automatic fetch_list();
      quiet = 0;
      fetch_only = 1;
      redirect_pct = 0;
      while (list.size() > 0) step();
      wait_idle();
    endtask

    initial begin
      int unsigned n_cycles;
      bit [31:0] d;
      longint t0;
      if (!$value$plusargs("CYCLES=%d", n_cycles)) n_cycles = 20000;
      model = new();
      mem = new();
      foreach (set_pool[i]) set_pool[i] = (i * 37 + $urandom % 16) % Sets;
      cycle = 0;
      checks = 0;
      mismatches = 0;
      slot_valid = 0;
      quiet = 1;
      fetch_only = 1;
      preloading = 0;
      redirect_pct = 0;
      op_pct = 0;
      pc = MemBase[31:3];
      f1_want = 0;
      f1_line = '0;
      flush = 0;
      fence_i = 0;
      csr_we = 0;
      csr_addr = '0;
      csr_wdata = '0;
      biu_rsp = '0;
      ext_we = 0;
      inj_tag = 0;
      rst_n = 0;
      repeat (3) @(negedge clk);
      rst_n = 1;

      // Miss and hit timing, fixed latency, no gaps: word k of a cold line is presented
      // 1 + Lat + k cycles after its take (Lat = L + 2 of the BIU), a hit 1 cycle after.
      mem.lat = Lat;
      for (int unsigned k = 0; k < 4; k++) begin
        automatic bit [31:0] wa = MemBase + 32'h10_0000 + 32'(k * 64) + 32'(k * 8);
        automatic bit [31:3] w = wa[31:3];
        for (int unsigned pass = 0; pass < 2; pass++) begin
          automatic longint tp = -1;
          wait_idle();
          list.push_back(w);
          quiet = 0;
          fetch_only = 1;
          t0 = -1;
          while ((list.size() > 0) || slot_valid) begin
            step();
            if (f1_take && (t0 < 0)) t0 = cycle;
            if (f2_present && (tp < 0)) tp = cycle;
            quiet = (list.size() == 0);
          end
          checks++;
          if ((pass == 0) && (tp - t0 != longint'(32'(1 + Lat + k))))
            fail($sformatf(
                 "miss of word %0d presented %0d cycles after its take, spec %0d",
                 k,
                 tp - t0,
                 1 + Lat + k
                 ));
          if ((pass == 1) && (tp - t0 != 1))
            fail($sformatf("hit presented %0d cycles after its take, spec 1", tp - t0));
        end
      end
      wait_idle();

      // Random traffic with backpressure, errors, stores, invalidates and parity errors.
      mem.gnt_pct = 60;
      mem.gap_pct = 30;
      mem.err_pct = 2;
      begin
        automatic bit [31:0] ea = MemBase + 32'(set_pool[0] * 32) + 32'(3 * Sets * 32);
        mem.err_lines[ea[31:5]] = 1;
      end
      fetch_only = 0;
      redirect_pct = 8;
      op_pct = 3;
      run_cycles(n_cycles);
      wait_idle();
      debug_dump();

      // Preload a range into a way with lock, thrash, then fetch the locked lines.
      begin
        automatic int unsigned way = $urandom % 2;
        automatic bit [31:0] fa = MemBase + 32'(set_pool[1] * 32) + 32'(4 * Sets * 32);
        automatic bit [31:5] first = fa[31:5];
        mem.err_pct = 0;
        quiet = 1;
        csr_next(12'h7C5, {22'd0, 1'b1, 1'b1, 6'd0, 1'(way), 1'b0});
        step();
        csr_next(12'h7C8, {first, 5'd0});
        step();
        preloading = 1;
        csr_next(12'h7C9, {first + 27'd3, 5'd0});
        step();
        do step(); while (csr_rdata[0]);
        wait_idle();
        preloading = 0;
        model.preload_end();
        debug_dump();
        op_pct = 0;
        fetch_only = 1;
        mem.err_pct = 2;
        run_cycles(n_cycles / 4);
        wait_idle();
        mem.err_pct = 0;
        for (int unsigned i = 0; i < 4; i++) begin
          for (int unsigned k = 0; k < 4; k++) list.push_back({first + 27'(i), 2'(k)});
        end
        fetch_list();
        for (int unsigned i = 0; i < 4; i++) begin
          automatic int unsigned s = (32'(first) + i) % Sets;
          checks++;
          if (!model.valid[s][way] || !model.lock[s][way])
            fail($sformatf("preloaded line %0d not held locked in the model", i));
        end
      end
      debug_dump();
      debug_dump();

      // Counters against the model.
      read_csr(12'h7CB, d);
      checks++;
      if (d != model.n_hit) fail($sformatf("ICHIT %0d, model %0d", d, model.n_hit));
      read_csr(12'h7CC, d);
      checks++;
      if (d != model.n_miss) fail($sformatf("ICMISS %0d, model %0d", d, model.n_miss));

      $display("icache: %0d hits, %0d refills, %0d data parity errors seen, %0d tag errors",
               model.n_hit, model.n_miss, n_perr, n_tperr);
      $display("icache: %0d refills after a wait, %0d invalidated in flight, %0d not allocated",
               model.n_pend, model.n_kill, model.n_noalloc);
      $display("icache: %0d checks, %0d mismatches", checks, mismatches);
      if ((mismatches != 0) || (checks < 1000)) $fatal(1, "icache: FAILED");
      $finish;
    end

    // Tag parity errors: the injection inverts one bit of a tag flop of the design, after the
    // falling edge at which step decided it and before the lookup of that cycle is checked.
    for (genvar s = 0; s < Sets; s++) begin : gen_tag_inj
      always @(negedge clk) begin
        #0.5;
        if (inj_tag && (inj_set == s)) begin
          if (inj_way == 0) begin
            dut.gen_set[s].tag_q[0][inj_bit] = !dut.gen_set[s].tag_q[0][inj_bit];
          end else begin
            dut.gen_set[s].tag_q[1][inj_bit] = !dut.gen_set[s].tag_q[1][inj_bit];
          end
        end
      end
    end

    always @(negedge clk) begin
      #0.7;
      inj_tag = 1'b0;
    end

    // Cycle watchdog.
    initial begin
      #(10 * 64'd5_000_000);
      $fatal(1, "icache tb: watchdog");
    end
  end

endmodule
