// od_trace_tb: unit testbench of the instruction trace unit (od_trace).
//
// Replays a retirement log written by the top-level testbench's od_rvfi_log (+log=FILE, one
// line per retirement: cycle slot pc insn pc_wdata trap intr intr_cause mode, hex) into
// rvfi_i, cycle for cycle, and writes the trace to +out=FILE as bytes. The check is outside:
// dv/trace (riscv-etrace) decodes the file with the program's ELF and compares it with the
// log. Sink +sink=port (default): the trace port, taken with probability +ready_pct (default
// 100) each cycle. +sink=buf: the trace buffer, +bufmode=0 circular or 1 stop-when-full, read
// through the register port, one word per +drain=N cycles while the log runs (0: only at the
// end). +stall=N: the port is also not ready in the first N of every 2N replay cycles.
// +filt_lo=H +filt_hi=H set the address filter. +start_at=N, +stop_at=M: START_BP, STOP_BP and
// a start_i, stop_i pulse N, M cycles after the replay begins.
// +sync=N sets TRACE_SYNC; +ts sets TRACE_CTRL.TS. At the end the unit is disabled (the
// last instruction is reported and the partial word flushed) and the rest is collected.
// Prints "od_trace_tb: lost=N words=M" (N: TRACE_LOST, compared by the runner with the
// decoded overflow markers); fails on a register error, a stuck port or a missing file (an
// overrun circular buffer shows in the decoded trace). Parameter CfgSel: 0
// npu-control, 1 sensor-hub.
// +flow=N instead of +log: a self-checking run on a random flow of N retirements
// (od_trace_flow, seed +seed), one or two a cycle or none, with EN and STOP_BP; then 8 idle
// cycles, the end of qualification (+end=stop, default: a stop_i pulse; +end=disable: EN
// cleared), 8 idle cycles, +after=M (default 40) unqualified retirements and +idle=K (default
// 4000) idle cycles with the port ready, the unit still enabled after a stop. The port's bytes,
// or with +sink=buf the circular buffer read the way a debugger reads it (TRACE_STATUS, then
// the words from TBUF_RPTR to TBUF_WPTR), must hold the whole trace of the N qualified
// instructions, ended by the ended_rep support packet; prints PASS or FAIL (+flow_debug: each
// decoded packet).
`timescale 1ns / 1ps
`include "od_trace_flow.svh"
module od_trace_tb
  import od_pkg::*;
  import od_trace_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam int unsigned Entries = Cfg.trace_buf_entries;

  logic        clk;
  logic        rst_n;
  od_rvfi_t    rvfi[NUM_SLOTS];
  logic        start;
  logic        stop;
  logic        reg_req;
  logic        reg_we;
  logic [7:0]  reg_addr;
  logic [31:0] reg_wdata;
  logic        reg_rvalid;
  logic [31:0] reg_rdata;
  logic        reg_err;
  logic        trace_valid;
  logic        trace_ready;
  logic [63:0] trace_data;
  logic [3:0]  trace_bytes;

  od_trace #(
    .Cfg(Cfg)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .rvfi_i        (rvfi),
    .start_i       (start),
    .stop_i        (stop),
    .reg_req_i     (reg_req),
    .reg_we_i      (reg_we),
    .reg_addr_i    (reg_addr),
    .reg_wdata_i   (reg_wdata),
    .reg_rvalid_o  (reg_rvalid),
    .reg_rdata_o   (reg_rdata),
    .reg_err_o     (reg_err),
    .trace_valid_o (trace_valid),
    .trace_ready_i (trace_ready),
    .trace_data_o  (trace_data),
    .trace_bytes_o (trace_bytes)
  );

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  string       log_path;
  string       out_path;
  string       sink;
  int          ready_pct;
  int          bufmode;
  int          drain;
  int          sync_period;
  int          stall;
  logic [31:0] filt_lo;
  logic [31:0] filt_hi;
  bit          filt = 1'b0;
  int          start_at;
  int          stop_at;
  int          out_fd;
  int          log_fd;
  longint unsigned words;
  bit          replay_done;

  // ------------------------------------------------------------------------------------------
  // Register port: one access at a time, answered in the next cycle
  // ------------------------------------------------------------------------------------------
  semaphore reg_lock;

  task automatic reg_access(input bit we, input logic [7:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    reg_lock.get(1);
    @(negedge clk);
    reg_req = 1'b1;
    reg_we = we;
    reg_addr = addr;
    reg_wdata = wdata;
    @(negedge clk);
    reg_req = 1'b0;
    if (reg_rvalid !== 1'b1) $fatal(1, "od_trace_tb: FAIL: no register response");
    if (reg_err !== 1'b0) $fatal(1, "od_trace_tb: FAIL: register error at %02x", addr);
    rdata = reg_rdata;
    reg_lock.put(1);
  endtask

  task automatic reg_write(input logic [7:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [7:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  // one buffer word at the read pointer, written to the output file
  task automatic buf_read_word();
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(TR_REG_DATA_LO, lo);
    reg_read(TR_REG_DATA_HI, hi);
    for (int b = 0; b < 4; b++) $fwrite(out_fd, "%c", lo[8*b+:8]);
    for (int b = 0; b < 4; b++) $fwrite(out_fd, "%c", hi[8*b+:8]);
    words++;
  endtask

  task automatic buf_unread(output int n, output bit wrapped, output bit full);
    logic [31:0] w;
    logic [31:0] r;
    logic [31:0] st;
    reg_read(TR_REG_STATUS, st);
    reg_read(TR_REG_WPTR, w);
    reg_read(TR_REG_RPTR, r);
    wrapped = st[2];
    full = st[3];
    n = int'((w - r) & (Entries - 1));
    if (full) n = Entries;
  endtask

  // ------------------------------------------------------------------------------------------
  // Log replay
  // ------------------------------------------------------------------------------------------
  task automatic replay();
    longint unsigned cyc;
    longint unsigned now;
    int unsigned slot;
    logic [31:0] pc;
    logic [31:0] insn;
    logic [31:0] npc;
    int unsigned trap;
    int unsigned intr;
    logic [31:0] cause;
    int unsigned mode;
    int n;
    bit have;
    now = 0;
    have = 0;
    forever begin
      if (!have) begin
        n = $fscanf(
            log_fd,
            "%h %h %h %h %h %h %h %h %h\n",
            cyc,
            slot,
            pc,
            insn,
            npc,
            trap,
            intr,
            cause,
            mode
        );
        if (n != 9) break;
        have = 1;
      end
      // the instructions of the log's cycle `now`
      @(negedge clk);
      rvfi[0] = '0;
      rvfi[1] = '0;
      while (have && cyc == now) begin
        rvfi[slot].valid = 1'b1;
        rvfi[slot].pc_rdata = pc;
        rvfi[slot].insn = insn;
        rvfi[slot].pc_wdata = npc;
        rvfi[slot].trap = trap[0];
        rvfi[slot].intr = intr[0];
        rvfi[slot].intr_cause = cause;
        rvfi[slot].mode = mode[1:0];
        n = $fscanf(log_fd, "%h %h %h %h %h %h %h %h %h\n", cyc, slot, pc, insn, npc, trap, intr,
                    cause, mode);
        have = (n == 9);
      end
      now++;
    end
    @(negedge clk);
    rvfi[0] = '0;
    rvfi[1] = '0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Trace port sink
  // ------------------------------------------------------------------------------------------
  byte unsigned stream[$];  // the bytes taken, in a +flow run
  always @(posedge clk) begin
    if (rst_n && trace_valid && trace_ready && sink == "port") begin
      for (int b = 0; b < int'(trace_bytes); b++) begin
        if (out_fd != 0) $fwrite(out_fd, "%c", trace_data[8*b+:8]);
        stream.push_back(trace_data[8*b+:8]);
      end
      words++;
    end
  end

  // ready with probability ready_pct, and never in the first half of every 2 * stall cycles
  longint unsigned tb_cycle = 0;
  always @(negedge clk) begin
    tb_cycle <= tb_cycle + 1;
    trace_ready <= ($urandom_range(99) < ready_pct) &&
                   !((stall > 0) && ((tb_cycle % (2 * 64'(stall))) < 64'(stall)) && !replay_done);
  end

  // +debug: the descriptors the encoder writes
  always @(posedge clk) begin
    if (rst_n && $test$plusargs("debug")) begin
      if (dut.u_encoder.u_pkt.n_wr != 0) begin
        $display("%0t desc0 kind=%0d nbr=%0d bmap=%08x addr=%08x pre=%0d post=%0d", $time,
                 dut.u_encoder.u_pkt.wr_desc[0].kind, dut.u_encoder.u_pkt.wr_desc[0].nbr,
                 dut.u_encoder.u_pkt.wr_desc[0].bmap, dut.u_encoder.u_pkt.wr_desc[0].addr,
                 dut.u_encoder.u_pkt.wr_desc[0].pre_sup, dut.u_encoder.u_pkt.wr_desc[0].post_sup);
      end
      if (dut.u_encoder.u_pkt.n_wr == 2) begin
        $display("%0t desc1 kind=%0d nbr=%0d bmap=%08x addr=%08x pre=%0d post=%0d", $time,
                 dut.u_encoder.u_pkt.wr_desc[1].kind, dut.u_encoder.u_pkt.wr_desc[1].nbr,
                 dut.u_encoder.u_pkt.wr_desc[1].bmap, dut.u_encoder.u_pkt.wr_desc[1].addr,
                 dut.u_encoder.u_pkt.wr_desc[1].pre_sup, dut.u_encoder.u_pkt.wr_desc[1].post_sup);
      end
      for (int s = 0; s < 2; s++) begin
        if (dut.u_encoder.cls_q[s].valid)
          $display(
              "%0t   rec%0d pc=%08x q=%0d b=%0d br=%0d tk=%0d upd=%0d mis=%0d bcnt=%0d",
              $time,
              s,
              dut.u_encoder.cls_q[s].pc,
              dut.u_encoder.cls_q[s].qual,
              dut.u_encoder.cls_q[s].begin_tr,
              dut.u_encoder.cls_q[s].branch,
              dut.u_encoder.cls_q[s].taken,
              dut.u_encoder.cls_q[s].updiscon,
              dut.u_encoder.cls_q[s].mismatch,
              dut.u_encoder.u_pkt.bcnt_q
          );
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Self-checking run on a random flow (+flow=N)
  // ------------------------------------------------------------------------------------------
  od_trace_flow flow;

  // Retirements first .. last - 1 of the flow, zero to two a cycle.
  task automatic drive_flow(int unsigned first, int unsigned last);
    int unsigned k;
    k = first;
    while (k < last) begin
      int unsigned n;
      @(negedge clk);
      rvfi[0] = '0;
      rvfi[1] = '0;
      n = $urandom_range(9);
      n = (n < 2) ? 0 : (n < 5) ? 1 : 2;
      for (int unsigned sl = 0; sl < n && k < last; sl++) begin
        rvfi[sl].valid = 1'b1;
        rvfi[sl].pc_rdata = flow.q[k].pc;
        rvfi[sl].insn = flow.q[k].insn;
        rvfi[sl].pc_wdata = flow.q[k].npc;
        rvfi[sl].mode = 2'b11;
        k++;
      end
    end
    @(negedge clk);
    rvfi[0] = '0;
    rvfi[1] = '0;
  endtask

  task automatic run_flow(int unsigned n);
    int unsigned after;
    int unsigned idle_cycles;
    int unsigned seed;
    string       end_how;
    logic [31:0] ctrl;
    logic [31:0] st;
    logic [31:0] w;
    logic [31:0] r;
    logic [31:0] lost;
    if (!$value$plusargs("after=%d", after)) after = 40;
    if (!$value$plusargs("idle=%d", idle_cycles)) idle_cycles = 4000;
    if (!$value$plusargs("end=%s", end_how)) end_how = "stop";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (end_how != "stop" && end_how != "disable")
      $fatal(1, "od_trace_tb: FAIL: +end=stop|disable");
    void'($urandom(seed));
    flow = new();
    flow.generate_flow(n + after);
    ready_pct = 100;
    ctrl = 32'h1;
    ctrl[1] = (sink == "buf");
    ctrl[5] = (end_how == "stop");
    reg_write(TR_REG_CTRL, ctrl);
    drive_flow(0, n);
    repeat (8) @(negedge clk);
    if (end_how == "stop") begin
      stop = 1'b1;
      @(negedge clk);
      stop = 1'b0;
    end else begin
      ctrl[0] = 1'b0;
      reg_write(TR_REG_CTRL, ctrl);
    end
    repeat (8) @(negedge clk);
    drive_flow(n, n + after);
    repeat (idle_cycles) @(negedge clk);
    if (sink == "buf") begin
      // a debugger after the stop trigger: status, pointers, then the unread words
      reg_read(TR_REG_STATUS, st);
      reg_read(TR_REG_WPTR, w);
      reg_read(TR_REG_RPTR, r);
      if (st[2]) $fatal(1, "od_trace_tb: FAIL: the buffer wrapped (flow too long for it)");
      for (logic [31:0] k = r; k != w; k = (k + 1) & (Entries - 1)) begin
        logic [31:0] lo;
        logic [31:0] hi;
        reg_read(TR_REG_DATA_LO, lo);
        reg_read(TR_REG_DATA_HI, hi);
        for (int b = 0; b < 4; b++) stream.push_back(lo[8*b+:8]);
        for (int b = 0; b < 4; b++) stream.push_back(hi[8*b+:8]);
        words++;
      end
    end
    reg_read(TR_REG_LOST, lost);
    reg_read(TR_REG_STATUS, st);
    $display("od_trace_tb: flow of %0d qualified and %0d unqualified retirements, end %s, sink %s:",
             n, after, end_how, sink);
    $display("od_trace_tb: %0d words, %0d bytes taken, TRACE_LOST %0d, TRACE_STATUS %h", words,
             stream.size(), lost, st);
    if (lost != 0) begin
      $display("FAIL: TRACE_LOST %0d with the sink always ready", lost);
      $fatal(1, "od_trace_tb failed");
    end
    if (!flow.check(stream, n)) begin
      $display("FAIL: %s", flow.msg);
      $fatal(1, "od_trace_tb failed");
    end
    $display("PASS");
    $finish;
  endtask

  // ------------------------------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------------------------------
  initial begin
    int n;
    reg_lock = new(1);
    rvfi[0] = '0;
    rvfi[1] = '0;
    start = 1'b0;
    stop = 1'b0;
    reg_req = 1'b0;
    reg_we = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    words = 0;
    replay_done = 0;
    out_fd = 0;
    if (!$value$plusargs("sink=%s", sink)) sink = "port";
    if ($value$plusargs("flow=%d", n)) begin
      if (sink != "port" && sink != "buf") $fatal(1, "od_trace_tb: FAIL: +sink=port|buf");
      rst_n = 1'b0;
      repeat (5) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      run_flow(n);
    end else begin
      log_mode();
    end
  end

  // The log replay (+log, +out): the trace is checked outside, by the decoder.
  task automatic log_mode();
    logic [31:0] lost;
    logic [31:0] ctrl;
    int idle;
    int n;
    bit wrapped;
    bit full;
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "od_trace_tb: FAIL: missing +log=FILE");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "od_trace_tb: FAIL: missing +out=FILE");
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("bufmode=%d", bufmode)) bufmode = 0;
    if (!$value$plusargs("drain=%d", drain)) drain = 0;
    if (!$value$plusargs("sync=%d", sync_period)) sync_period = 0;
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (sink != "port" && sink != "buf") $fatal(1, "od_trace_tb: FAIL: +sink=port|buf");
    log_fd = $fopen(log_path, "r");
    if (log_fd == 0) $fatal(1, "od_trace_tb: FAIL: cannot open %s", log_path);
    out_fd = $fopen(out_path, "wb");
    if (out_fd == 0) $fatal(1, "od_trace_tb: FAIL: cannot open %s", out_path);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    reg_write(TR_REG_SYNC, sync_period);
    if ($value$plusargs("filt_lo=%h", filt_lo) && $value$plusargs("filt_hi=%h", filt_hi)) begin
      reg_write(TR_REG_ADDR_LO, filt_lo);
      reg_write(TR_REG_ADDR_HI, filt_hi);
      filt = 1'b1;
    end
    ctrl = 32'h1;
    ctrl[1] = (sink == "buf");
    ctrl[2] = bufmode[0];
    ctrl[3] = $test$plusargs("ts");
    ctrl[6] = filt;
    if (!$value$plusargs("start_at=%d", start_at)) start_at = -1;
    if (!$value$plusargs("stop_at=%d", stop_at)) stop_at = -1;
    ctrl[4] = (start_at >= 0);
    ctrl[5] = (stop_at >= 0);
    reg_write(TR_REG_CTRL, ctrl);
    fork
      begin
        replay();
        replay_done = 1;
      end
      begin
        // start and stop pulses (breakpoint and watchpoint matches) at replay cycles
        for (int c = 0; !replay_done && (c <= start_at || c <= stop_at); c++) begin
          @(negedge clk);
          start = (c == start_at);
          stop = (c == stop_at);
        end
        @(negedge clk);
        start = 1'b0;
        stop = 1'b0;
      end
      begin
        // buffer drain while the log runs
        if (sink == "buf" && drain > 0) begin
          while (!replay_done) begin
            repeat (drain) @(negedge clk);
            buf_unread(n, wrapped, full);
            if (n > 0) buf_read_word();
          end
        end
      end
    join
    // end: disable (reports the last instruction, flushes the partial word), then collect
    repeat (20) @(negedge clk);
    ctrl[0] = 1'b0;
    reg_write(TR_REG_CTRL, ctrl);
    if (sink == "port") begin
      ready_pct = 100;
      idle = 0;
      for (int c = 0; c < 100000 && idle < 200; c++) begin
        @(negedge clk);
        idle = trace_valid ? 0 : idle + 1;
      end
      if (idle < 200) $fatal(1, "od_trace_tb: FAIL: trace port did not drain");
    end else begin
      // read until the buffer stays empty (words held back by a full buffer follow)
      idle = 0;
      while (idle < 4) begin
        repeat (50) @(negedge clk);
        buf_unread(n, wrapped, full);
        for (int k = 0; k < n; k++) buf_read_word();
        idle = (n == 0) ? idle + 1 : 0;
      end
    end
    reg_read(TR_REG_LOST, lost);
    $fclose(out_fd);
    $display("od_trace_tb: lost=%0d words=%0d", lost, words);
    $finish;
  endtask
endmodule
