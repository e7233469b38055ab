// od_axi_slave_agent: memory model answering od_top's AXI4 master port.
//
// Accepts AW, W and AR with a configurable ready probability (backpressure), answers each
// burst after a random latency between min_latency and max_latency cycles, in order of
// acceptance (legal for any ID mix), and returns SLVERR for addresses inside the error window,
// outside the memory window (mem_base, mem_bytes; no window when mem_bytes is 0) and the
// device window (dev_base, dev_bytes: the test device, OKAY) or, at random, for err_pct
// percent of bursts. Bursts FIXED, INCR and WRAP of any size up to
// the 64-bit bus. A valid, once raised, holds until its handshake. Idle (never ready) while
// enabled is 0.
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
  // state
  logic [7:0] mem[logic [31:0]];
  burst_t aw_q[$];
  burst_t b_q[$];
  burst_t ar_q[$];
  resp_t resp_q;
  longint unsigned cycle;
  int unsigned reads_done;
  int unsigned writes_done;

  function new(virtual od_axi_mst_if vif);
    this.vif = vif;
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

  function bit in_err_window(logic [31:0] addr);
    if (mem_bytes != 0 && (addr < mem_base || addr - mem_base >= mem_bytes) &&
        !(dev_bytes != 0 && addr >= dev_base && addr - dev_base < dev_bytes)) begin
      return 1'b1;
    end
    return err_bytes != 0 && addr >= err_base && addr - err_base < err_bytes;
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function longint unsigned due_cycle();
    return cycle + longint'($urandom_range(max_latency, min_latency));
  endfunction

  task run();
    req_t req;
    resp_t d;
    burst_t b;
    logic [31:0] a;
    forever begin
      @(vif.cb);
      cycle++;
      req = vif.cb.req;
      if (vif.cb.rst_ni !== 1'b1 || !enabled) begin
        aw_q.delete();
        b_q.delete();
        ar_q.delete();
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
          b.due = due_cycle();
          b_q.push_back(b);
        end
      end
      if (resp_q.b_valid && req.b_ready) begin
        void'(b_q.pop_front());
        writes_done++;
      end
      if (req.ar_valid && resp_q.ar_ready) begin
        b = '{addr: req.ar.addr, len: req.ar.len, size: req.ar.size, burst: req.ar.burst,
              id: req.ar.id, beat: 0, due: 0, err: 0};
        b.err = in_err_window(req.ar.addr) || chance(err_pct);
        b.due = due_cycle();
        ar_q.push_back(b);
      end
      if (resp_q.r_valid && req.r_ready) begin
        ar_q[0].beat++;
        if (resp_q.r.last) begin
          void'(ar_q.pop_front());
          reads_done++;
        end
      end

      // Outputs of the next cycle.
      d = '0;
      d.aw_ready = chance(ready_pct);
      d.ar_ready = chance(ready_pct);
      d.w_ready = (aw_q.size() != 0) && chance(ready_pct);
      if (b_q.size() != 0 && b_q[0].due <= cycle) begin
        d.b_valid = 1'b1;
        d.b.id = b_q[0].id;
        d.b.resp = b_q[0].err ? `OD_AXI_RESP_SLVERR : `OD_AXI_RESP_OKAY;
      end
      if (ar_q.size() != 0 && ar_q[0].due <= cycle) begin
        a = beat_addr(ar_q[0], ar_q[0].beat);
        d.r_valid = 1'b1;
        d.r.id = ar_q[0].id;
        d.r.resp = ar_q[0].err ? `OD_AXI_RESP_SLVERR : `OD_AXI_RESP_OKAY;
        d.r.last = (ar_q[0].beat == int'(ar_q[0].len));
        for (int l = 0; l < od_pkg::AXI_STRB_W; l++) begin
          d.r.data[8*l+:8] = ar_q[0].err ? 8'h00 : read_byte({a[31:3], 3'b000} + 32'(l));
        end
      end
      resp_q = d;
      vif.cb.resp <= d;
    end
  endtask
endclass
