// od_irq_tb: unit testbench of the interrupt controller (od_irq_ctrl), self-checking against
// the transaction-level model od_irq_model in every cycle: irq_valid_o, irq_id_o,
// irq_level_o, the register responses and every source's effective priority (the cycle of
// every morph step, od_irq_morph_check) must match exactly.
//
// Phases: reset from random state; directed latency measurement (level and edge sources,
// synchronizer output to irq_valid_o and pin to irq_valid_o); directed morph step times
// (raise and lower, against the cycle numbers of the specification); the levels, IC_SWI,
// the handler table and the bus-error source; an entry withdrawn by a re-vector (the
// withdrawn source keeps its counter and level and is presented in the cycle the rule
// gives); random traffic (sources toggling, register writes and reads, errors, acks, handler
// completions, running level changes) with a reset under traffic half-way. Plusargs:
// +seed=n (default 1), +CYCLES=n random cycles (default 200000). Parameter CfgSel: 0
// npu-control, 1 sensor-hub.
// Inputs change at the falling edge of clk; outputs are sampled 1 ns after it.
module od_irq_tb
  import od_pkg::*;
  import od_irq_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam int unsigned NumSrc = Cfg.irq_sources;
  localparam int unsigned MaxSrc = 64;
  localparam int unsigned BerrSrc = 64;  // the bus-error source's number (specification)
  localparam int unsigned SpecLatency = 3;
  localparam logic [31:0] Base = Cfg.periph_base;

  logic                clk;
  logic                rst_n;
  logic [NumSrc-1:0]   irq;
  od_tcm_req_t         reg_req;
  od_tcm_rsp_t         reg_rsp;
  logic                irq_valid;
  logic [6:0]          irq_id;
  logic [3:0]          irq_level;
  logic [31:0]         irq_handler;
  logic                irq_handler_en;
  logic                irq_pending;
  logic [4:0]          cur_level;   // 0 thread mode, 16 + L a handler of level L
  logic                ack;
  logic [6:0]          ack_id;
  logic                done;
  logic [6:0]          done_id;
  logic                done_repend;  // the done withdraws the source's entry (re-vector)
  logic                bus_err;
  logic [31:0]         bus_err_addr;

  od_irq_ctrl #(
    .Cfg      (Cfg),
    .reg_req_t(od_tcm_req_t),
    .reg_rsp_t(od_tcm_rsp_t)
  ) u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .irq_i        (irq),
    .bus_err_i     (bus_err),
    .bus_err_addr_i(bus_err_addr),
    .reg_req_i    (reg_req),
    .reg_rsp_o    (reg_rsp),
    .irq_valid_o  (irq_valid),
    .irq_id_o     (irq_id),
    .irq_level_o  (irq_level),
    .irq_handler_o   (irq_handler),
    .irq_handler_en_o(irq_handler_en),
    .irq_pending_o   (irq_pending),
    .cur_level_i  (cur_level),
    .irq_ack_i    (ack),
    .irq_ack_id_i (ack_id),
    .irq_done_i   (done),
    .irq_done_id_i(done_id),
    .irq_done_repend_i(done_repend)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ------------------------------------------------------------------------------------------
  // Stimulus of the next cycle, set by the phases before each call of run_cycle
  // ------------------------------------------------------------------------------------------
  od_irq_model model;
  od_irq_morph_check morph_chk;
  bit          raw         [MaxSrc];
  bit          next_rst_n;
  od_tcm_req_t next_req;
  int unsigned next_level;
  bit          next_done;
  bit [6:0]    next_done_id;
  bit          next_repend;
  bit          next_berr;
  bit [31:0]   next_berr_addr;
  int unsigned berr_pct;      // chance of a bus-error pulse per cycle, in tenths of percent
  int unsigned berr_pulses;
  int unsigned ack_pct;       // chance of an ack of a valid request, in percent
  bit          ack_now;       // ack the request of the next cycle, if one is presented
  longint      cycle;
  int unsigned errors;
  int unsigned acks;
  int unsigned dones;
  int unsigned repends;
  int unsigned reads;
  int unsigned writes;
  int unsigned reg_errors;
  int unsigned valid_cycles;
  int unsigned pending_cycles;
  int unsigned berr_acks;
  int unsigned seen_pending_not_en;
  int unsigned last_ack_level;
  // corner cases seen (reported at the end)
  int unsigned seen_ack_and_done;
  int unsigned seen_edge_rise_at_ack;
  int unsigned seen_suppressed;
  int unsigned seen_cfg_write_counting;
  int unsigned seen_below_level;
  bit          last_ack;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  // One clock cycle: drive, sample, decide the ack, check against the model, advance it.
  task automatic run_cycle();
    bit          exp_valid;
    int unsigned exp_id;
    int unsigned exp_level;
    bit          exp_rvalid;
    bit          exp_err;
    bit [31:0]   exp_rdata;
    @(negedge clk);
    rst_n = next_rst_n;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      irq[i] = raw[i];
    end
    reg_req = next_req;
    cur_level = 5'(next_level);
    done = next_done;
    done_id = next_done_id;
    done_repend = next_repend;
    bus_err = next_berr;
    bus_err_addr = next_berr_addr;
    ack = 1'b0;
    ack_id = '0;
    #1;
    if (irq_valid && (ack_now || ($urandom_range(99) < ack_pct))) begin
      ack = 1'b1;
      ack_id = irq_id;
    end
    #1;
    if (!rst_n) begin
      model.reset();
      morph_chk.reset();
    end else begin
      // the effective priority of every source, the cycle of every morph step
      for (int unsigned i = 0; i <= BerrSrc; i++) begin
        int unsigned d;
        if (!model.exists(i)) continue;
        d = (i == BerrSrc) ? 32'(u_dut.eff_prio[NumSrc]) : 32'(u_dut.eff_prio[i]);
        if (!morph_chk.sample(cycle, i, d, model.eff[i], model.prio[i])) begin
          fail(morph_chk.msg);
        end
      end
      exp_valid = model.expect_valid(next_level);
      exp_id = model.expect_id();
      exp_level = model.expect_level();
      if ((irq_valid !== exp_valid) || (32'(irq_id) != exp_id) ||
          (32'(irq_level) != exp_level)) begin
        fail($sformatf(
             "output valid %0b id %0d level %0d, expected valid %0b id %0d level %0d",
             irq_valid,
             irq_id,
             irq_level,
             exp_valid,
             exp_id,
             exp_level
             ));
      end
      if ((irq_handler !== model.expect_handler()) ||
          (irq_handler_en !== model.expect_handler_en())) begin
        fail($sformatf(
             "handler %h enable %0b, expected %h enable %0b",
             irq_handler,
             irq_handler_en,
             model.expect_handler(),
             model.expect_handler_en()
             ));
      end
      if (irq_pending !== model.expect_pending()) begin
        fail($sformatf("irq_pending_o %0b, expected %0b", irq_pending, model.expect_pending()));
      end
      if (irq_pending) pending_cycles++;
      if (irq_pending && !model.en) seen_pending_not_en++;
      if (reg_rsp.gnt !== reg_req.req) begin
        fail("gnt differs from req");
      end
      model.expect_rsp(exp_rvalid, exp_err, exp_rdata);
      if (reg_rsp.rvalid !== exp_rvalid) begin
        fail($sformatf("rvalid %0b, expected %0b", reg_rsp.rvalid, exp_rvalid));
      end else if (exp_rvalid) begin
        if ((reg_rsp.err !== exp_err) || (reg_rsp.rdata !== {2{exp_rdata}})) begin
          fail($sformatf(
               "read response err %0b data %h, expected err %0b data %h",
               reg_rsp.err,
               reg_rsp.rdata,
               exp_err,
               exp_rdata
               ));
        end
      end
      if (irq_valid) valid_cycles++;
      if (ack && (ack_id == 7'(BerrSrc))) berr_acks++;
      if (ack) begin
        acks++;
        last_ack = 1;
        last_ack_level = 32'(irq_level);
      end
      if (done) dones++;
      if (done && done_repend) repends++;
      if (ack && done) seen_ack_and_done++;
      if (ack && model.trig[ack_id] && model.sync[ack_id] && !model.sync_prev[ack_id]) begin
        seen_edge_rise_at_ack++;
      end
      if (model.win_valid[1] && !model.expect_present()) seen_suppressed++;
      if (model.expect_present() && model.en && !exp_valid) seen_below_level++;
      if (reg_req.req && reg_req.we && (reg_req.addr[15:9] == 7'h08) &&
          (32'(reg_req.addr[8:2]) <= BerrSrc) && (model.mcount[reg_req.addr[8:2]] != 0)) begin
        seen_cfg_write_counting++;
      end
      if (reg_req.req) begin
        if (reg_req.we) writes++;
        else reads++;
      end
      model.step(raw, reg_req.req, reg_req.we, reg_req.addr, reg_req.wdata, reg_req.be, ack,
                 32'(ack_id), done, 32'(done_id), done_repend, next_level, bus_err, bus_err_addr);
      if (bus_err) berr_pulses++;
      if (reg_rsp.rvalid && reg_rsp.err) reg_errors++;
    end
    cycle++;
    next_req = '0;
    ack_now = 0;
    next_done = 0;
    next_repend = 0;
    next_berr = ($urandom_range(999) < berr_pct);
    next_berr_addr = $urandom();
  endtask

  // ------------------------------------------------------------------------------------------
  // Register accesses
  // ------------------------------------------------------------------------------------------
  function automatic od_tcm_req_t make_req(bit we, int unsigned off, bit [31:0] data);
    od_tcm_req_t req;
    bit [31:0]   other;
    req = '0;
    other = $urandom();
    req.req = 1'b1;
    req.we = we;
    req.addr = Base + off;
    req.wdata = off[2] ? {data, other} : {other, data};
    if (we) begin
      req.be = off[2] ? 8'hF0 : 8'h0F;
    end else begin
      req.be = ($urandom_range(1) != 0) ? 8'hFF : (off[2] ? 8'hF0 : 8'h0F);
    end
    return req;
  endfunction

  task automatic reg_write(int unsigned off, bit [31:0] data);
    next_req = make_req(1'b1, off, data);
    run_cycle();
  endtask

  // A read; the data is checked by run_cycle against the model in the next cycle.
  task automatic reg_read(int unsigned off, output bit [31:0] data);
    next_req = make_req(1'b0, off, '0);
    run_cycle();
    run_cycle();
    data = reg_rsp.rdata[31:0];
  endtask

  function automatic bit [31:0] cfg_word(int unsigned prio, int unsigned limit, int unsigned step,
                                         bit dir, bit men, int unsigned period);
    return (period << 16) | (32'(men) << 13) | (32'(dir) << 12) | (step << 8) | (limit << 4) | prio;
  endfunction

  task automatic idle(int unsigned n);
    repeat (n) run_cycle();
  endtask

  task automatic apply_reset(int unsigned n);
    next_rst_n = 0;
    idle(n);
    next_rst_n = 1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: latency from the synchronized input and from the pin to irq_valid_o
  // ------------------------------------------------------------------------------------------
  task automatic measure_latency(int unsigned src, bit edge_trig);
    longint t_pin;
    longint t_sync;
    longint t_valid;
    longint t_pend;
    bit [31:0] rd;
    reg_write('h1000 + 4 * src, cfg_word(9, 0, 0, 0, 0, 0));
    reg_write('h0100 + 4 * (src / 32), 32'(1) << (src % 32));
    reg_write('h0120 + 4 * (src / 32), 32'(edge_trig) << (src % 32));
    reg_write('h0004, 32'h1);
    idle(4);
    raw[src] = 1;
    t_pin = cycle;
    t_sync = -1;
    t_valid = -1;
    t_pend = -1;
    for (int k = 0; k < 20; k++) begin
      run_cycle();
      if ((t_pend < 0) && irq_pending) t_pend = cycle - 1;
      if ((t_sync < 0) && u_dut.irq_sync[src]) t_sync = cycle - 1;
      if ((t_valid < 0) && irq_valid) t_valid = cycle - 1;
    end
    $display("latency %s source %0d: pin at cycle %0d, synchronized at %0d, irq_valid_o at %0d",
             edge_trig ? "edge " : "level", src, t_pin, t_sync, t_valid);
    $display("  pin -> synchronized %0d, synchronized -> irq_valid_o %0d, pin -> irq_valid_o %0d",
             t_sync - t_pin, t_valid - t_sync, t_valid - t_pin);
    if ((t_sync < 0) || (t_valid - t_sync != longint'(SpecLatency))) begin
      fail($sformatf(
           "latency synchronized -> valid %0d, specified %0d", t_valid - t_sync, SpecLatency));
    end
    // irq_pending_o follows the request condition one cycle later
    if (t_pend - t_sync != longint'(SpecLatency) + 1) begin
      fail($sformatf(
           "latency synchronized -> irq_pending_o %0d, specified %0d",
           t_pend - t_sync,
           SpecLatency + 1
           ));
    end
    reg_read('h0008, rd);
    if (!rd[31] || (32'(rd[6:0]) != src) || (rd[11:8] != 4'd9)) begin
      fail($sformatf("IC_STATUS %h after the latency test of source %0d", rd, src));
    end
    raw[src] = 0;
    reg_write('h0100 + 4 * (src / 32), 0);
    reg_write('h0118 + 4 * (src / 32), 32'(1) << (src % 32));
    reg_write('h1000 + 4 * src, 0);
    idle(6);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: morph step times, expected from the specification's cycle numbers
  // ------------------------------------------------------------------------------------------
  task automatic check_morph(int unsigned src, int unsigned prio, int unsigned limit,
                             int unsigned step, bit dir, int unsigned period,
                             int unsigned expect_levels[$]);
    longint      t_sync;
    longint      t_change[$];
    int unsigned levels[$];
    int unsigned prev;
    reg_write('h1000 + 4 * src, cfg_word(prio, limit, step, dir, 1, period));
    reg_write('h0100 + 4 * (src / 32), 32'(1) << (src % 32));
    reg_write('h0004, 32'h1);
    idle(3);
    raw[src] = 1;
    t_sync = -1;
    prev = 99;
    for (int k = 0; k < (expect_levels.size() + 2) * period + 10; k++) begin
      run_cycle();
      if ((t_sync < 0) && u_dut.irq_sync[src]) t_sync = cycle - 1;
      if (irq_valid && (32'(irq_level) != prev)) begin
        t_change.push_back(cycle - 1);
        levels.push_back(32'(irq_level));
        prev = 32'(irq_level);
      end
    end
    $display("morph source %0d %s prio %0d limit %0d step %0d period %0d, synchronized at %0d",
             src, dir ? "lower" : "raise", prio, limit, step, period, t_sync);
    foreach (levels[k]) begin
      $display("  level %0d presented at cycle %0d (synchronized + %0d)", levels[k], t_change[k],
               t_change[k] - t_sync);
    end
    if (levels.size() != expect_levels.size()) begin
      fail($sformatf("morph levels %p, expected %p", levels, expect_levels));
    end else begin
      for (int k = 0; k < levels.size(); k++) begin
        // the first level shows at SpecLatency, each step period cycles after the previous
        if ((levels[k] != expect_levels[k]) ||
            (t_change[k] != t_sync + longint'(SpecLatency) + longint'(k * period))) begin
          fail($sformatf(
               "morph step %0d: level %0d at cycle %0d, expected %0d at %0d",
               k,
               levels[k],
               t_change[k],
               expect_levels[k],
               t_sync + longint'(SpecLatency) + longint'(k * period)
               ));
        end
      end
    end
    raw[src] = 0;
    reg_write('h0100 + 4 * (src / 32), 0);
    reg_write('h1000 + 4 * src, 0);
    idle(6);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: level 0 is usable; the running level's thread mode is below it; THRESH = 0 is no
  // threshold and THRESH = t holds back levels 0..t. Expected values from the specification.
  // ------------------------------------------------------------------------------------------
  task automatic expect_request(bit valid, int unsigned id, int unsigned level, string what);
    idle(4);
    if ((irq_valid !== valid) || (valid && ((32'(irq_id) != id) || (32'(irq_level) != level))))
        begin
      fail($sformatf(
           "%s: valid %0b id %0d level %0d, specified valid %0b id %0d level %0d",
           what,
           irq_valid,
           irq_id,
           irq_level,
           valid,
           id,
           level
           ));
    end
  endtask

  // Bits of sources a and b (where on) in word w of a banked vector.
  function automatic bit [31:0] two_bits(int unsigned w, int unsigned a, bit a_on, int unsigned b,
                                         bit b_on);
    bit [31:0] value;
    value = '0;
    if (a_on && (a / 32 == w)) value[a%32] = 1'b1;
    if (b_on && (b / 32 == w)) value[b%32] = 1'b1;
    return value;
  endfunction

  // Sources a and b enabled at priorities pa and pb (edge where ea, eb), presentation on.
  task automatic setup_two(int unsigned a, int unsigned pa, bit ea, int unsigned b, int unsigned pb,
                           bit eb);
    reg_write('h1000 + 4 * a, cfg_word(pa, 0, 0, 0, 0, 0));
    reg_write('h1000 + 4 * b, cfg_word(pb, 0, 0, 0, 0, 0));
    for (int unsigned w = 0; w < 2; w++) begin
      reg_write('h0120 + 4 * w, two_bits(w, a, ea, b, eb));
      reg_write('h0100 + 4 * w, two_bits(w, a, 1, b, 1));
    end
    reg_write('h0004, 32'h1);
    next_level = 0;
  endtask

  task automatic clear_two(int unsigned a, int unsigned b);
    for (int unsigned w = 0; w < 2; w++) begin
      reg_write('h0100 + 4 * w, 0);
      reg_write('h0118 + 4 * w, 32'hFFFF_FFFF);
      reg_write('h0120 + 4 * w, 0);
    end
    reg_write('h1000 + 4 * a, 0);
    reg_write('h1000 + 4 * b, 0);
    idle(6);
  endtask

  task automatic check_levels();
    int unsigned lo;
    int unsigned hi;
    lo = 5;
    hi = NumSrc - 3;
    setup_two(lo, 0, 1, hi, 1, 1);
    reg_write('h0110 + 4 * (lo / 32), 32'(1) << (lo % 32));
    expect_request(1, lo, 0, "level 0 in thread mode");
    next_level = 16;
    expect_request(0, 0, 0, "level 0 in a level-0 handler");
    next_level = 0;
    reg_write('h0004, 32'h11);
    expect_request(0, 0, 0, "level 0 under THRESH 1");
    reg_write('h0110 + 4 * (hi / 32), 32'(1) << (hi % 32));
    expect_request(0, 0, 0, "level 1 under THRESH 1");
    reg_write('h0004, 32'h01);
    next_level = 16;
    expect_request(1, hi, 1, "level 1 in a level-0 handler");
    next_level = 17;
    expect_request(0, 0, 0, "level 1 in a level-1 handler");
    next_level = 0;
    reg_write('h0118 + 4 * (hi / 32), 32'(1) << (hi % 32));
    expect_request(1, lo, 0, "level 0 again after the level-1 source is cleared");
    if (!irq_pending) fail("irq_pending_o low with a request");
    reg_write('h0004, 32'h00);
    expect_request(0, 0, 0, "presentation off");
    if (!irq_pending) fail("irq_pending_o low with presentation off and a source pending");
    next_level = 16;
    idle(2);
    if (irq_pending) fail("irq_pending_o high with no source above the running level");
    clear_two(lo, hi);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: IC_SWI sets and clears one edge source's pending bit; a level source ignores it
  // ------------------------------------------------------------------------------------------
  task automatic check_swi();
    int unsigned e;
    int unsigned l;
    e = NumSrc - 1;
    l = 2;
    setup_two(e, 7, 1, l, 12, 0);
    reg_write('h000C, 32'h8000_0000 | l);
    expect_request(0, 0, 0, "IC_SWI set of a level source");
    reg_write('h000C, 32'h8000_0000 | e);
    expect_request(1, e, 7, "IC_SWI set of an edge source");
    reg_write('h000C, 32'h8000_0000 | 32'h40 | (e & 32'h3F));
    reg_write('h000C, e);
    expect_request(0, 0, 0, "IC_SWI clear of an edge source");
    clear_two(e, l);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: the winner's SRC_VEC entry is presented with it, in the cycle of the request
  // ------------------------------------------------------------------------------------------
  task automatic check_handler();
    int unsigned a;
    int unsigned b;
    bit [31:0]   rd;
    a = 1;
    b = NumSrc - 2;
    setup_two(a, 4, 1, b, 9, 1);
    reg_write('h2000 + 4 * a, 32'h8000_1237);
    reg_write('h2000 + 4 * b, 32'h8000_4560);
    reg_read('h2000 + 4 * a, rd);
    if (rd != 32'h8000_1235) fail($sformatf("SRC_VEC read %h, specified 80001235", rd));
    reg_write('h0110 + 4 * (a / 32), 32'(1) << (a % 32));
    expect_request(1, a, 4, "source with hardware vectoring");
    if ((irq_handler !== 32'h8000_1234) || (irq_handler_en !== 1'b1)) begin
      fail($sformatf("handler %h enable %0b, specified 80001234 1", irq_handler, irq_handler_en));
    end
    reg_write('h0110 + 4 * (b / 32), 32'(1) << (b % 32));
    expect_request(1, b, 9, "source without hardware vectoring");
    if ((irq_handler !== 32'h8000_4560) || (irq_handler_en !== 1'b0)) begin
      fail($sformatf("handler %h enable %0b, specified 80004560 0", irq_handler, irq_handler_en));
    end
    reg_write('h2000 + 4 * a, 0);
    reg_write('h2000 + 4 * b, 0);
    clear_two(a, b);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: the bus-error source. A pulse sets IC_BERR.FLAG and captures the address; a
  // second pulse keeps the first address; the source is requested three cycles after the
  // pulse with its own number, priority and table entry, and loses a tie to an external
  // source; write 1 clears the flag, and an error in the cycle of the clear wins.
  // ------------------------------------------------------------------------------------------
  task automatic check_berr();
    bit [31:0] rd;
    longint    t_pulse;
    longint    t_valid;
    int unsigned e;
    e = NumSrc - 1;
    reg_write('h1000 + 4 * BerrSrc, cfg_word(6, 0, 0, 0, 0, 0));
    reg_write('h2000 + 4 * BerrSrc, 32'h8000_0A01);
    reg_write('h0018, 32'h1);
    reg_write('h0004, 32'h1);
    next_level = 0;
    idle(2);
    next_berr = 1;
    next_berr_addr = 32'hA000_0010;
    run_cycle();
    t_pulse = cycle - 1;
    t_valid = -1;
    next_berr = 1;
    next_berr_addr = 32'hA000_0020;
    for (int k = 0; k < 8; k++) begin
      run_cycle();
      if ((t_valid < 0) && irq_valid) t_valid = cycle - 1;
    end
    $display("bus error: pulse at cycle %0d, irq_valid_o at %0d", t_pulse, t_valid);
    if (t_valid - t_pulse != longint'(SpecLatency)) begin
      fail($sformatf("bus-error latency %0d, specified %0d", t_valid - t_pulse, SpecLatency));
    end
    if ((32'(irq_id) != BerrSrc) || (irq_level != 4'd6) || (irq_handler !== 32'h8000_0A00) ||
        !irq_handler_en) begin
      fail($sformatf(
           "bus-error request id %0d level %0d handler %h %0b",
           irq_id,
           irq_level,
           irq_handler,
           irq_handler_en
           ));
    end
    reg_read('h0010, rd);
    if (rd != 32'h1) fail($sformatf("IC_BERR %h, specified 1", rd));
    reg_read('h0014, rd);
    if (rd != 32'hA000_0010) fail($sformatf("IC_BERR_ADDR %h, specified a0000010", rd));
    // an external source of the same level wins the tie
    reg_write('h1000 + 4 * e, cfg_word(6, 0, 0, 0, 0, 0));
    reg_write('h0120 + 4 * (e / 32), 32'(1) << (e % 32));
    reg_write('h0100 + 4 * (e / 32), 32'(1) << (e % 32));
    reg_write('h0110 + 4 * (e / 32), 32'(1) << (e % 32));
    expect_request(1, e, 6, "external source against the bus-error source at one level");
    reg_write('h0118 + 4 * (e / 32), 32'(1) << (e % 32));
    // write 0 does not clear; write 1 clears
    reg_write('h0010, 32'h0);
    expect_request(1, BerrSrc, 6, "bus-error source after IC_BERR written with 0");
    reg_write('h0010, 32'h1);
    expect_request(0, 0, 0, "bus-error source after its clear");
    reg_read('h0014, rd);
    if (rd != 32'hA000_0010) fail($sformatf("IC_BERR_ADDR %h after the clear", rd));
    // a clear performed in the cycle of an error: the error wins and its address is taken
    next_req = make_req(1'b1, 'h0010, 32'h1);
    run_cycle();
    next_berr = 1;
    next_berr_addr = 32'hA000_0030;
    run_cycle();
    reg_read('h0010, rd);
    if (rd != 32'h1) fail($sformatf("IC_BERR %h after an error at its clear", rd));
    reg_read('h0014, rd);
    if (rd != 32'hA000_0030) fail($sformatf("IC_BERR_ADDR %h, specified a0000030", rd));
    reg_write('h0010, 32'h1);
    reg_write('h0018, 32'h0);
    reg_write('h1000 + 4 * BerrSrc, 0);
    reg_write('h2000 + 4 * BerrSrc, 0);
    clear_two(e, e);
  endtask

  // ------------------------------------------------------------------------------------------
  // Directed: an entry withdrawn by a re-vector is no service. Source a (edge, PRIO 3, raise by
  // 5 to MLIMIT 13 every 37 cycles) waits behind source b (level, PRIO 12), which is entered;
  // at b's done (b's input low) a is acknowledged at level 8, then b's input rises again and b
  // re-vectors the entry (ack of b, done of a with repend). Registers chapter, morphing: a
  // holds its counter and level from its ack to the withdrawal and counts on from them, so it
  // is presented at 13 over b's handler in cycle c0 + 3 + 2 x 37 + the held cycles (c0: a's
  // synchronized input, the latency rule of check_morph); od_irq_morph_check compares the
  // level of every cycle with the model. The ack and done timing is the trap unit's.
  // ------------------------------------------------------------------------------------------
  task automatic wait_request(int unsigned id, int unsigned limit, string what);
    int unsigned k;
    k = 0;
    while (!(irq_valid && (32'(irq_id) == id)) && (k < limit)) begin
      run_cycle();
      k++;
    end
    if (k == limit) fail($sformatf("%s: source %0d not presented in %0d cycles", what, id, limit));
  endtask

  // The handler of id returns (a done that does not withdraw), to running level level.
  task automatic handler_done(int unsigned id, int unsigned level);
    next_done = 1;
    next_done_id = 7'(id);
    next_level = level;
    run_cycle();
  endtask

  task automatic check_withdraw();
    int unsigned a;
    int unsigned b;
    longint      t_sync;
    longint      t_ack_a;
    longint      t_withdraw;
    longint      t_expect;
    longint      t_seen;
    int unsigned seen_level;
    a = (NumSrc > 26) ? 26 : 10;
    b = (NumSrc > 57) ? 57 : 9;
    reg_write('h1000 + 4 * a, cfg_word(3, 13, 5, 0, 1, 37));
    reg_write('h1000 + 4 * b, cfg_word(12, 0, 0, 0, 0, 0));
    for (int unsigned w = 0; w < 2; w++) begin
      reg_write('h0120 + 4 * w, two_bits(w, a, 1, b, 0));
      reg_write('h0100 + 4 * w, two_bits(w, a, 1, b, 1));
    end
    reg_write('h0004, 32'h1);
    next_level = 0;
    idle(3);
    // both inputs rise in one cycle; b is entered at its first presentation
    raw[a] = 1;
    raw[b] = 1;
    t_sync = -1;
    while (!irq_valid) begin
      run_cycle();
      if ((t_sync < 0) && u_dut.irq_sync[a]) t_sync = cycle - 1;
    end
    if (32'(irq_id) != b) fail($sformatf("withdrawal: source %0d presented first", irq_id));
    ack_now = 1;
    run_cycle();
    next_level = 16 + 12;
    raw[a] = 0;
    // b's handler: 40 cycles, its input falls 8 cycles before the done
    idle(32);
    raw[b] = 0;
    idle(8);
    handler_done(b, 0);
    // a is presented (morphed to 8) and acknowledged
    wait_request(a, 10, "withdrawal, tail-chain of a");
    ack_now = 1;
    t_ack_a = cycle;
    run_cycle();
    next_level = 16 + 8;
    // b's input rises in a's entry window; b beats level 8 and re-vectors the entry
    raw[b] = 1;
    wait_request(b, 10, "withdrawal, re-vector by b");
    ack_now = 1;
    next_done = 1;
    next_done_id = 7'(a);
    next_repend = 1;
    t_withdraw = cycle;
    run_cycle();
    next_level = 16 + 12;
    // a, waiting again, is presented over b's handler once it reaches 13
    t_expect = t_sync + longint'(SpecLatency) + 2 * 37 + (t_withdraw - t_ack_a + 1);
    t_seen = -1;
    seen_level = 0;
    for (int k = 0; k < 200 && t_seen < 0; k++) begin
      run_cycle();
      if (irq_valid) begin
        t_seen = cycle - 1;
        seen_level = 32'(irq_level);
      end
    end
    $display("withdrawal: a = %0d synchronized at %0d, acknowledged at %0d, withdrawn at %0d;", a,
             t_sync, t_ack_a, t_withdraw);
    $display("  presented over b's handler at %0d with level %0d (specified: %0d, level 13)",
             t_seen, seen_level, t_expect);
    if ((t_seen != t_expect) || (32'(irq_id) != a) || (seen_level != 13)) begin
      fail($sformatf(
           "withdrawn source %0d presented at cycle %0d level %0d, specified cycle %0d level 13",
           irq_id,
           t_seen,
           seen_level,
           t_expect
           ));
    end
    ack_now = 1;
    run_cycle();
    next_level = 16 + 13;
    idle(4);
    handler_done(a, 16 + 12);
    idle(4);
    raw[b] = 0;
    idle(4);
    handler_done(b, 0);
    clear_two(a, b);
  endtask

  // ------------------------------------------------------------------------------------------
  // Random traffic
  // ------------------------------------------------------------------------------------------
  function automatic bit [31:0] random_cfg();
    int unsigned prio;
    int unsigned period;
    prio = ($urandom_range(5) == 0) ? 0 : $urandom_range(15);
    case ($urandom_range(
        9
    ))
      0: period = 0;
      1: period = $urandom_range(200, 13);
      2: period = $urandom_range(65535, 60000);
      default: period = $urandom_range(12, 1);
    endcase
    return cfg_word(
        prio,
        $urandom_range(
            15
        ),
        $urandom_range(
            4
        ),
        1'($urandom_range(
            1
        )),
        $urandom_range(
            9
        ) < 7,
        period
    ) | (32'($urandom_range(
        3
    )) << 14);
  endfunction

  // A source number: mostly an external source, sometimes the bus-error source or a number
  // without a source.
  function automatic int unsigned random_src();
    case ($urandom_range(
        15
    ))
      0: return $urandom_range(MaxSrc);
      1: return BerrSrc;
      default: return $urandom_range(NumSrc - 1);
    endcase
  endfunction

  function automatic od_tcm_req_t random_access();
    int unsigned pick;
    int unsigned src;
    od_tcm_req_t req;
    pick = $urandom_range(99);
    src = random_src();
    if (pick < 25) begin
      req = make_req(1'b1, 'h1000 + 4 * src, random_cfg());
    end else if (pick < 29) begin
      // handler table entries (all 32 bits written; bit 1 reads 0)
      req = make_req(1'b1, 'h2000 + 4 * src, $urandom());
    end else if (pick < 30) begin
      req = make_req(1'b1, 'h0100 + 4 * $urandom_range(1),
                     $urandom_range(3) != 0 ? 32'hFFFF_FFFF : $urandom());
    end else if (pick < 36) begin
      req = make_req(1'b1, 'h0120 + 4 * $urandom_range(1), $urandom());
    end else if (pick < 44) begin
      req = make_req(1'b1, 'h0108 + 8 * $urandom_range(2) + 4 * $urandom_range(1),
                     $urandom() & $urandom());
    end else if (pick < 47) begin
      req = make_req(
          1'b1,
          'h0004,
          32'($urandom_range(
              9
          ) != 0) | (($urandom_range(
              4
          ) == 0) ? ($urandom_range(
              15) << 4) : 0) | ($urandom() & 32'hFFFF_FF0E)
      );
    end else if (pick < 50) begin
      // software interrupt: set or clear one source (sometimes a number without a source)
      req = make_req(
          1'b1,
          'h000C,
          (32'($urandom_range(
              1
          )) << 31) | ($urandom() & 32'h7FFF_FF80) | (($urandom_range(
              7
          ) == 0) ? $urandom_range(
              127) : random_src())
      );
    end else if (pick < 51) begin
      // bus-error status: write 1 to clear (sometimes 0), enable of the bus-error source
      if ($urandom_range(2) != 0) begin
        req = make_req(1'b1, 'h0010, $urandom() | 32'($urandom_range(3) != 0));
      end else begin
        req = make_req(1'b1, 'h0018, $urandom() | 32'($urandom_range(3) != 0));
      end
    end else if (pick < 52) begin
      // writes to read-only registers are ignored
      case ($urandom_range(
          3
      ))
        0: req = make_req(1'b1, 'h0000, $urandom());
        1: req = make_req(1'b1, ($urandom_range(1) != 0) ? 'h0008 : 'h0014, $urandom());
        2: req = make_req(1'b1, 'h0128 + 4 * $urandom_range(1), $urandom());
        default: req = make_req(1'b1, 'h0200 + 4 * $urandom_range(8), $urandom());
      endcase
    end else if (pick < 90) begin
      case ($urandom_range(
          6
      ))
        0: req = make_req(1'b0, 4 * $urandom_range(6), 0);
        1: req = make_req(1'b0, 'h0100 + 4 * $urandom_range(11), 0);
        2, 3: req = make_req(1'b0, 'h0200 + 4 * $urandom_range(8), 0);
        4: req = make_req(1'b0, ($urandom_range(1) != 0) ? 'h0008 : 'h2000 + 4 * src, 0);
        default: req = make_req(1'b0, 'h1000 + 4 * src, 0);
      endcase
    end else begin
      // errors: unmapped offsets, misaligned addresses, sub-word or two-lane writes
      case ($urandom_range(
          4
      ))
        0: begin
          int unsigned offs[10] = '{
              'h001C,
              'h0030,
              'h0130,
              'h0224,
              'h0240,
              'h1104,
              'h1200,
              'h2104,
              'h3000,
              'hFFFC
          };
          req = make_req(1'($urandom_range(1)), offs[$urandom_range(9)], $urandom());
        end
        1: begin
          req = make_req(1'($urandom_range(1)), 'h1000 + 4 * src, $urandom());
          req.addr = req.addr + $urandom_range(3, 1);
        end
        2: begin
          req = make_req(1'b1, 'h0100, $urandom());
          req.be = 8'hFF;
        end
        3: begin
          req = make_req(1'($urandom_range(1)), 'h1000 + 4 * src, $urandom());
          req.be = req.addr[2] ? 8'h30 : 8'h03;
        end
        default: begin
          req = make_req(1'b0, 'h0004, 0);
          req.be = 8'h00;
        end
      endcase
    end
    return req;
  endfunction

  task automatic configure_all();
    for (int unsigned i = 0; i < NumSrc; i++) begin
      reg_write('h1000 + 4 * i, random_cfg());
    end
    reg_write('h0100, 32'hFFFF_FFFF);
    reg_write('h0104, 32'hFFFF_FFFF);
    reg_write('h0120, $urandom());
    reg_write('h0124, $urandom());
    reg_write('h1000 + 4 * BerrSrc, random_cfg());
    reg_write('h0018, 32'h1);
    reg_write('h0004, 32'h1);
  endtask

  task automatic random_phase(int unsigned n, int unsigned reset_at);
    int unsigned flip_range;
    flip_range = NumSrc * 2;
    ack_pct = 35;
    berr_pct = 4;
    for (int unsigned k = 0; k < n; k++) begin
      if (k == reset_at) begin
        $display("reset under traffic at cycle %0d", cycle);
        next_rst_n = 0;
        for (int unsigned r = 0; r < 3; r++) begin
          for (int unsigned i = 0; i < NumSrc; i++) begin
            if ($urandom_range(flip_range - 1) == 0) raw[i] = !raw[i];
          end
          next_req = '0;
          run_cycle();
        end
        next_rst_n = 1;
        configure_all();
      end
      for (int unsigned i = 0; i < NumSrc; i++) begin
        if ($urandom_range(flip_range - 1) == 0) raw[i] = !raw[i];
      end
      if ($urandom_range(99) < 30) next_req = random_access();
      if (last_ack && ($urandom_range(1) == 0)) begin
        next_level = 16 + last_ack_level;
      end else if ($urandom_range(99) < 3) begin
        next_level = ($urandom_range(2) == 0) ? 0 : 16 + $urandom_range(15);
      end
      last_ack = 0;
      if ($urandom_range(99) < 6) begin
        int unsigned start;
        // the active sources in turn from a random one; the bus-error source after the last
        start = $urandom_range(NumSrc);
        for (int unsigned j = 0; j <= NumSrc; j++) begin
          int unsigned k;
          int unsigned id;
          k = (start + j) % (NumSrc + 1);
          id = (k == NumSrc) ? BerrSrc : k;
          if (!next_done && model.active[id]) begin
            next_done = 1;
            next_done_id = 7'(id);
            // a quarter of the dones withdraw the entry, as the trap unit's re-vector does
            next_repend = ($urandom_range(3) == 0);
          end
        end
      end
      run_cycle();
    end
    ack_pct = 0;
    berr_pct = 0;
    next_level = 0;
  endtask

  // ------------------------------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned n_cycles;
    bit [31:0]   rd;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", n_cycles)) n_cycles = 200000;
    void'($urandom(seed));
    model = new(NumSrc);
    morph_chk = new();
    for (int i = 0; i < MaxSrc; i++) raw[i] = 0;
    next_req = '0;
    next_level = 0;
    next_done = 0;
    next_done_id = 0;
    next_repend = 0;
    ack_now = 0;
    next_berr = 0;
    next_berr_addr = 0;
    berr_pct = 0;
    berr_pulses = 0;
    ack_pct = 0;
    cycle = 0;
    rst_n = 0;
    irq = '0;
    reg_req = '0;
    cur_level = '0;
    ack = 0;
    ack_id = '0;
    done = 0;
    done_id = '0;
    bus_err = 0;
    bus_err_addr = '0;
    $display("od_irq_tb: %0d sources, seed %0d, %0d random cycles", NumSrc, seed, n_cycles);
    apply_reset(3);
    idle(2);

    // identification
    reg_read('h0000, rd);
    if (rd != ((SpecLatency << 12) | (4 << 8) | NumSrc)) fail($sformatf("IC_INFO %h", rd));

    // a read in the cycle right after a write returns the written value
    next_req = make_req(1'b1, 'h1000 + 4 * (NumSrc - 1), 32'h1234_f5a7);
    run_cycle();
    reg_read('h1000 + 4 * (NumSrc - 1), rd);
    if (rd != 32'h1234_35a7) fail($sformatf("SRC_CFG read after write %h", rd));
    reg_write('h1000 + 4 * (NumSrc - 1), 0);

    // latency, first and last source, level and edge
    measure_latency(0, 0);
    measure_latency(NumSrc - 1, 0);
    measure_latency(NumSrc / 2, 1);

    // morph step times
    check_morph(1, 3, 11, 2, 0, 7, '{3, 5, 7, 9, 11});
    check_morph(NumSrc - 2, 12, 2, 3, 1, 5, '{12, 9, 6, 3, 2});
    check_morph(2, 14, 15, 4, 0, 1, '{14, 15});
    check_morph(3, 2, 0, 5, 1, 3, '{2, 0});
    check_morph(4, 0, 6, 3, 0, 4, '{0, 3, 6});

    // sixteen usable levels, thread mode below level 0, the threshold
    check_levels();
    check_swi();
    check_handler();
    check_berr();
    check_withdraw();

    // random traffic with a reset half-way
    configure_all();
    random_phase(n_cycles, n_cycles / 2);
    idle(4);

    $display("od_irq_tb: %0d cycles, %0d acks, %0d dones, %0d cycles with irq_valid_o", cycle,
             acks, dones, valid_cycles);
    $display("od_irq_tb: %0d morph steps, %0d reads, %0d writes, %0d error responses",
             model.morph_steps, reads, writes, reg_errors);
    $display("od_irq_tb: corner cases: %0d ack with done, %0d edge at its ack, %0d suppressed",
             seen_ack_and_done, seen_edge_rise_at_ack, seen_suppressed);
    $display("od_irq_tb: %0d SRC_CFG writes while counting, %0d presented below level",
             seen_cfg_write_counting, seen_below_level);
    $display("od_irq_tb: %0d cycles with irq_pending_o, %0d of them with IC_CTRL.EN = 0",
             pending_cycles, seen_pending_not_en);
    $display("od_irq_tb: %0d bus-error pulses, %0d bus-error entries", berr_pulses, berr_acks);
    $display("od_irq_tb: %0d effective-priority checks, %0d morph steps checked at their cycle",
             morph_chk.checks, morph_chk.steps);
    if (morph_chk.steps == 0) begin
      $display("FAIL: no morph step checked");
      errors++;
    end
    $display("od_irq_tb: %0d dones withdrawing an entry", repends);
    if (repends == 0) begin
      $display("FAIL: no done withdrew an entry");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "od_irq_tb failed");
    end
  end
endmodule
