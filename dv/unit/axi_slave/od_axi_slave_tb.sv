// od_axi_slave_tb: unit test of od_axi_slave with the three od_tcm instances behind it.
//
// A random AXI master (od_axi_slave_tb_master) drives the slave and checks every R beat and
// B response against a byte-accurate memory model; random core-side requesters
// (od_axi_slave_tb_core) on the TCM core ports create bank conflicts. The model starts from
// the RAM contents (read through the RAM backdoor mem_q). Sequence: random traffic with
// backpressure and out-of-range bursts (+txns=N transactions) and two resets under traffic,
// after each of which the bytes of the unfinished writes are taken from the RAMs again; a
// drain and a compare of every byte of the three TCMs with the model; the throughput
// measurements (64-beat INCR read and write bursts into Y DTCM with no core traffic, with the
// core reading one bank every cycle, with the core on the slave's next bank, and with the
// core reading a stream of 32-bit words as a FIR's Y loads do); a
// concurrent read and write; directed bursts the protocol forbids (4 KB crossing, WRAP of 3
// and 12 beats, reserved type; read and write each); a final compare. Prints beats per cycle and PASS, or ends with
// $fatal. Plusargs: +txns=N (default 4000); the seed is the simulator's (+verilator+seed+N).
// CfgSel selects the configuration: 0 npu-control, 1 sensor-hub.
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

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodPs) clk = ~clk;
  end

  od_bus_pkg::od_axi_slv_req_t  axi_req;
  od_bus_pkg::od_axi_slv_resp_t axi_resp;
  od_tcm_req_t                  slv_req   [NumTcm];
  od_tcm_rsp_t                  slv_rsp   [NumTcm];
  od_tcm_req_t                  core_req  [NumTcm];
  od_tcm_rsp_t                  core_rsp  [NumTcm];
  logic                         gen_en;
  int unsigned                  gen_pct;
  int unsigned                  valid_pct;
  int unsigned                  ready_pct;
  int unsigned                  core_mode [NumTcm];
  int unsigned                  core_pct;
  int unsigned                  in_flight;

  od_axi_slave #(
    .Cfg        (Cfg),
    .axi_req_t  (od_bus_pkg::od_axi_slv_req_t),
    .axi_resp_t (od_bus_pkg::od_axi_slv_resp_t),
    .tcm_req_t  (od_tcm_req_t),
    .tcm_rsp_t  (od_tcm_rsp_t)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .axi_req_i   (axi_req),
    .axi_resp_o  (axi_resp),
    .itcm_req_o  (slv_req[0]),
    .itcm_rsp_i  (slv_rsp[0]),
    .xdtcm_req_o (slv_req[1]),
    .xdtcm_rsp_i (slv_rsp[1]),
    .ydtcm_req_o (slv_req[2]),
    .ydtcm_rsp_i (slv_rsp[2])
  );

  od_tcm #(
    .Cfg   (Cfg),
    .Base  (Cfg.itcm_base),
    .Bytes (Cfg.itcm_bytes),
    .CoreHonoursRefuse (1'b0)
  ) u_itcm (
    .clk_i      (clk),
    .rst_ni     (rst_n),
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
    .rst_ni     (rst_n),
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
    .rst_ni     (rst_n),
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
    .rst_ni    (rst_n),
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
    .rst_ni    (rst_n),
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
    .rst_ni    (rst_n),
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

  task automatic wait_done(od_axi_slave_tb_txn t);
    longint unsigned start;
    start = 0;
    while (!t.done) begin
      @(posedge clk);
      start++;
      if (start > DrainTimeout) $fatal(1, "od_axi_slave_tb: timeout waiting for %s", t.sprint());
    end
  endtask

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
    model = new(Cfg.itcm_base, Cfg.itcm_bytes, Cfg.xdtcm_base, Cfg.xdtcm_bytes, Cfg.ydtcm_base,
                Cfg.ydtcm_bytes);
    rst_n = 1'b0;
    gen_en = 1'b0;
    gen_pct = 40;
    valid_pct = 70;
    ready_pct = 70;
    core_pct = 50;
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

    // Directed bursts the protocol forbids, inside the X and Y DTCMs, so that a burst the
    // slave processed would change the memory: each must answer SLVERR on every beat (read)
    // or on B after all its W beats (write), and write nothing (final compare).
    begin
      longint unsigned refused_before;
      refused_before = refused_seen;
      for (int unsigned kind = 0; kind < 4; kind++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          od_axi_slave_tb_txn t;
          t = incr_burst(w == 1, ((kind % 2 == 1) ? Cfg.xdtcm_base : Cfg.ydtcm_base) + 32'h800, 4,
                         kind + 8);
          case (kind)
            0: t.addr = t.addr + 32'h800 - 32'h10;  // 4 beats of 8 bytes, 2 in the next page
            1: t.burst = 2;  // WRAP of 4 beats is legal: made 3 beats below
            2: t.burst = 3;  // reserved
            default: begin  // WRAP of 12 beats
              t.burst = 2;
              t.len = 11;
            end
          endcase
          if (kind == 1) t.len = 2;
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
      if (refused_seen - refused_before != 8) tb_error("a directed forbidden burst was not seen");
      if (refused_before == 0) tb_error("no forbidden burst in the random traffic");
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
