// od_axi_slave_agent: memory model answering od_top's AXI4 master port.
//
// Accepts AW, W and AR with a configurable ready probability (backpressure), answers each
// burst after a random latency between min_latency and max_latency cycles (io_latency for the
// device window when it is not 0), in order of acceptance, or with ooo set in any order
// across IDs (oldest first per ID, as AXI4 requires), and returns SLVERR for addresses inside
// the error window, outside the memory window (mem_base, mem_bytes; no window when mem_bytes is
// 0), the test device (dev_base, dev_bytes) and the device window (io_base, io_bytes; memory
// with OKAY answers at a device address) or, at random, for err_pct percent of bursts. Bursts
// FIXED, INCR and WRAP of any size up to the 64-bit bus. A valid, once raised, holds until its
// handshake. Every accepted AR and AW is counted per start address (rd_count, wr_count) for
// the end-of-test check of device accesses; reordered counts responses given ahead of an
// older burst. Idle (never ready) while enabled is 0. Plusargs: +axi_mem_ooo,
// +axi_dev_latency=N (N cycles from the AR handshake to the cycle before the R handshake).
// Windows for the external-access tests: a read in a silent window (silent_base[k],
// silent_bytes) is accepted and never answered, and as AXI4 orders responses per ID it holds
// back every later read of its ID; a read in the late window (late_base, late_bytes) is
// answered OKAY late_latency cycles after its AR; writes to both answer SLVERR. Fixed
// latencies, counted as the timing chapter counts a slave latency (from the AR handshake to
// the R handshake, from the last W handshake to the B handshake): rd_fixed and b_fixed (0:
// the random or device latency above), from +axi_fixed_latency=L and +axi_b_latency=L or at
// run time from the program's words axi_slave_ctl (simulation registers, read from the
// reference model's memory every cycle: [0] rd_fixed, [1] b_fixed, [2] a new value holds
// AW ready low for its bits [15:0] cycles).
class od_axi_slave_agent;
  typedef od_bus_pkg::od_axi_mst_req_t req_t;
  typedef od_bus_pkg::od_axi_mst_resp_t resp_t;
  typedef od_bus_pkg::od_axi_mst_aw_chan_t aw_t;
  typedef od_bus_pkg::od_axi_mst_ar_chan_t ar_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [od_pkg::AXI_MST_ID_W-1:0] id;
    int unsigned beat;
    longint unsigned due;
    bit err;
  } burst_t;

  virtual od_axi_mst_if vif;
  // configuration
  bit enabled;
  int unsigned min_latency;
  int unsigned max_latency;
  int unsigned ready_pct;
  int unsigned err_pct;
  logic [31:0] err_base;
  logic [31:0] err_bytes;
  logic [31:0] mem_base;
  logic [31:0] mem_bytes;
  logic [31:0] dev_base;
  logic [31:0] dev_bytes;
  logic [31:0] io_base;
  logic [31:0] io_bytes;
  int unsigned io_latency;
  bit ooo;
  logic [31:0] silent_base[2];
  logic [31:0] silent_bytes;
  logic [31:0] late_base;
  logic [31:0] late_bytes;
  int unsigned late_latency;
  int unsigned rd_fixed;
  int unsigned b_fixed;
  // state
  logic [7:0] mem[logic [31:0]];
  burst_t aw_q[$];
  burst_t b_q[$];
  burst_t ar_q[$];
  resp_t resp_q;
  longint unsigned cycle;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned rd_count[logic [31:0]];
  int unsigned wr_count[logic [31:0]];
  int unsigned reordered;
  int r_sel;
  int b_sel;
  int unsigned ctl_addr;
  int unsigned aw_hold;
  int unsigned hold_seen;

  function new(virtual od_axi_mst_if vif);
    this.vif = vif;
    vif.resp = '0;  // valids low before the first clock edge (in reset)
    enabled = 0;
    min_latency = 1;
    max_latency = 4;
    ready_pct = 100;
    err_pct = 0;
    err_base = '0;
    err_bytes = '0;
    mem_base = '0;
    mem_bytes = '0;
    dev_base = '0;
    dev_bytes = '0;
    io_base = '0;
    io_bytes = '0;
    io_latency = 0;
    silent_base = '{'0, '0};
    silent_bytes = '0;
    late_base = '0;
    late_bytes = '0;
    late_latency = 1;
    rd_fixed = 0;
    b_fixed = 0;
    ctl_addr = 0;
    aw_hold = 0;
    hold_seen = 0;
    ooo = $test$plusargs("axi_mem_ooo");
    void'($value$plusargs("axi_dev_latency=%d", io_latency));
    void'($value$plusargs("axi_fixed_latency=%d", rd_fixed));
    void'($value$plusargs("axi_b_latency=%d", b_fixed));
    r_sel = -1;
    b_sel = -1;
    reordered = 0;
    cycle = 0;
    reads_done = 0;
    writes_done = 0;
    resp_q = '0;
  endfunction

  function void write_byte(logic [31:0] addr, logic [7:0] data);
    mem[addr] = data;
  endfunction

  function logic [7:0] read_byte(logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  // Address of beat n of a burst (AXI4 rules for FIXED, INCR and WRAP).
  static function logic [31:0] beat_addr(burst_t b, int unsigned n);
    logic [31:0] bytes;
    logic [31:0] aligned;
    logic [31:0] total;
    logic [31:0] lower;
    logic [31:0] a;
    bytes = 32'd1 << b.size;
    aligned = b.addr & ~(bytes - 1);
    case (b.burst)
      `OD_AXI_BURST_FIXED: return b.addr;
      `OD_AXI_BURST_WRAP: begin
        total = bytes * (32'(b.len) + 1);
        lower = b.addr & ~(total - 1);
        a = aligned + bytes * n;
        if (a >= lower + total) a = a - total;
        return a;
      end
      default: return (n == 0) ? b.addr : aligned + bytes * n;
    endcase
  endfunction

  function bit in_io_window(logic [31:0] addr);
    return io_bytes != 0 && addr >= io_base && addr - io_base < io_bytes;
  endfunction

  function bit in_silent_window(logic [31:0] addr);
    foreach (silent_base[k]) begin
      if (silent_bytes != 0 && addr >= silent_base[k] && addr - silent_base[k] < silent_bytes) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit in_late_window(logic [31:0] addr);
    return late_bytes != 0 && addr >= late_base && addr - late_base < late_bytes;
  endfunction

  function bit in_err_window(logic [31:0] addr);
    if (mem_bytes != 0 && (addr < mem_base || addr - mem_base >= mem_bytes) &&
        !(dev_bytes != 0 && addr >= dev_base && addr - dev_base < dev_bytes) &&
        !in_io_window(
            addr
        )) begin
      return 1'b1;
    end
    return err_bytes != 0 && addr >= err_base && addr - err_base < err_bytes;
  endfunction

  // Number of bursts accepted and not yet answered.
  function int unsigned in_flight();
    return aw_q.size() + b_q.size() + ar_q.size();
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Cycle from which a burst accepted (AR) or completed (last W) at this edge may be
  // answered; a fixed latency L puts its handshake L cycles after that handshake.
  function longint unsigned due_cycle(logic [31:0] addr, bit write);
    if (!write && in_silent_window(addr)) return '1;
    if (!write && in_late_window(addr)) return cycle + longint'(late_latency) - 1;
    if (write && b_fixed != 0) return cycle + longint'(b_fixed) - 1;
    if (!write && rd_fixed != 0) return cycle + longint'(rd_fixed) - 1;
    if (io_latency != 0 && in_io_window(addr)) return cycle + longint'(io_latency);
    return cycle + longint'($urandom_range(max_latency, min_latency));
  endfunction

  // The program's simulation registers axi_slave_ctl, as the reference model holds them.
  function void read_ctl();
    int unsigned hold;
    if (ctl_addr == 0) return;
    rd_fixed = od_model_read_mem(ctl_addr);
    b_fixed = od_model_read_mem(ctl_addr + 4);
    hold = od_model_read_mem(ctl_addr + 8);
    if (hold != hold_seen) aw_hold = hold & 32'hffff;
    hold_seen = hold;
  endfunction

  // Accesses counted since the last clear, and their sum over the device window.
  function void clear_counts();
    rd_count.delete();
    wr_count.delete();
  endfunction

  function int unsigned io_total(bit writes);
    int unsigned n;
    n = 0;
    if (writes) begin
      foreach (wr_count[a]) if (in_io_window(a)) n += wr_count[a];
    end else begin
      foreach (rd_count[a]) if (in_io_window(a)) n += rd_count[a];
    end
    return n;
  endfunction

  // Index of the burst to answer next in q (-1: none due): the oldest when in order; with ooo,
  // a random one among the oldest burst of each ID, if due.
  function int pick(ref burst_t q[$]);
    int cand[$];
    bit seen[logic [od_pkg::AXI_MST_ID_W-1:0]];
    if (!ooo) return (q.size() != 0 && q[0].due <= cycle) ? 0 : -1;
    foreach (q[i]) begin
      if (!seen.exists(q[i].id)) begin
        seen[q[i].id] = 1'b1;
        if (q[i].due <= cycle) cand.push_back(i);
      end
    end
    if (cand.size() == 0) return -1;
    cand.shuffle();
    if (cand[0] != 0) reordered++;
    return cand[0];
  endfunction

  task run();
    req_t req;
    resp_t d;
    burst_t b;
    logic [31:0] a;
    // Valids low as soon as the reset falls, as the AXI specification asks of an interface in
    // reset (the clocked process below drives them from the next edge on).
    fork
      forever begin
        @(negedge vif.rst_ni);
        vif.resp = '0;
      end
    join_none
    if (od_model_elf_symbol("axi_slave_ctl", ctl_addr) == 0) ctl_addr = 0;
    forever begin
      @(vif.cb);
      cycle++;
      req = vif.cb.req;
      read_ctl();
      if (vif.cb.rst_ni !== 1'b1 || !enabled) begin
        aw_q.delete();
        b_q.delete();
        ar_q.delete();
        r_sel = -1;
        b_sel = -1;
        resp_q = '0;
        vif.cb.resp <= '0;
        continue;
      end

      // Handshakes of this edge, against what was driven in the cycle before it.
      if (req.aw_valid && resp_q.aw_ready) begin
        b = '{addr: req.aw.addr, len: req.aw.len, size: req.aw.size, burst: req.aw.burst,
              id: req.aw.id, beat: 0, due: 0, err: 0};
        b.err = in_err_window(req.aw.addr) || chance(err_pct);
        aw_q.push_back(b);
        if (wr_count.exists(req.aw.addr)) wr_count[req.aw.addr]++;
        else wr_count[req.aw.addr] = 1;
      end
      if (req.w_valid && resp_q.w_ready) begin
        a = beat_addr(aw_q[0], aw_q[0].beat);
        for (int l = 0; l < od_pkg::AXI_STRB_W; l++) begin
          if (req.w.strb[l] && !aw_q[0].err) begin
            write_byte({a[31:3], 3'b000} + 32'(l), req.w.data[8*l+:8]);
          end
        end
        aw_q[0].beat++;
        if (req.w.last) begin
          b = aw_q.pop_front();
          b.due = due_cycle(b.addr, 1'b1);
          b_q.push_back(b);
        end
      end
      if (resp_q.b_valid && req.b_ready) begin
        b_q.delete(b_sel);
        b_sel = -1;
        writes_done++;
      end
      if (req.ar_valid && resp_q.ar_ready) begin
        b = '{addr: req.ar.addr, len: req.ar.len, size: req.ar.size, burst: req.ar.burst,
              id: req.ar.id, beat: 0, due: 0, err: 0};
        b.err = in_late_window(req.ar.addr) ? 1'b0 : in_err_window(req.ar.addr) || chance(err_pct);
        b.due = due_cycle(req.ar.addr, 1'b0);
        ar_q.push_back(b);
        if (rd_count.exists(req.ar.addr)) rd_count[req.ar.addr]++;
        else rd_count[req.ar.addr] = 1;
      end
      if (resp_q.r_valid && req.r_ready) begin
        ar_q[r_sel].beat++;
        if (resp_q.r.last) begin
          ar_q.delete(r_sel);
          r_sel = -1;
          reads_done++;
        end
      end

      // Outputs of the next cycle.
      d = '0;
      d.aw_ready = (aw_hold == 0) && chance(ready_pct);
      if (aw_hold != 0) aw_hold--;
      d.ar_ready = chance(ready_pct);
      d.w_ready = (aw_q.size() != 0) && chance(ready_pct);
      // A response once chosen stays (its valid holds) until its handshake; a read burst
      // returns all its beats before another one starts.
      if (b_sel < 0) b_sel = pick(b_q);
      if (b_sel >= 0) begin
        d.b_valid = 1'b1;
        d.b.id = b_q[b_sel].id;
        d.b.resp = b_q[b_sel].err ? `OD_AXI_RESP_SLVERR : `OD_AXI_RESP_OKAY;
      end
      if (r_sel < 0) r_sel = pick(ar_q);
      if (r_sel >= 0) begin
        a = beat_addr(ar_q[r_sel], ar_q[r_sel].beat);
        d.r_valid = 1'b1;
        d.r.id = ar_q[r_sel].id;
        d.r.resp = ar_q[r_sel].err ? `OD_AXI_RESP_SLVERR : `OD_AXI_RESP_OKAY;
        d.r.last = (ar_q[r_sel].beat == int'(ar_q[r_sel].len));
        for (int l = 0; l < od_pkg::AXI_STRB_W; l++) begin
          d.r.data[8*l+:8] = ar_q[r_sel].err ? 8'h00 : read_byte({a[31:3], 3'b000} + 32'(l));
        end
      end
      resp_q = d;
      vif.cb.resp <= d;
    end
  endtask
endclass
