// od_axi_master_agent: drives od_top's AXI4 slave port (an external master reaching the TCMs).
//
// write_burst and read_burst run one burst each and may be called from parallel processes:
// the address channels take bursts in call order, W beats follow their AW in order, and
// responses are matched by ID (in order per ID, as AXI4 requires). Bursts FIXED, INCR and
// WRAP; the valid of each channel may be delayed at random (valid_pct) and B and R ready
// apply backpressure (ready_pct); plusargs +axi_slv_valid=PCT and +axi_slv_ready=PCT set them.
// Idle by default: nothing is driven until a burst is called. Reset: a burst called while
// rst_ni is low waits for its end; a reset aborts every burst in flight (it returns with its
// data empty and SLVERR; the caller tells an abort by a change of resets during the call) and
// drops what the port had not yet answered. A B or R beat for an ID
// with no burst waiting (a lost or duplicated response) counts in unexpected.
class od_axi_master_agent;
  typedef od_bus_pkg::od_axi_slv_req_t req_t;
  typedef od_bus_pkg::od_axi_slv_resp_t resp_t;
  typedef od_bus_pkg::od_axi_slv_aw_chan_t aw_t;
  typedef od_bus_pkg::od_axi_slv_w_chan_t w_t;
  typedef od_bus_pkg::od_axi_slv_ar_chan_t ar_t;
  typedef od_bus_pkg::od_axi_slv_b_chan_t b_t;
  typedef od_bus_pkg::od_axi_slv_r_chan_t r_t;
  localparam int unsigned NumIds = 2 ** od_pkg::AXI_SLV_ID_W;

  virtual od_axi_slv_if vif;
  int unsigned valid_pct;
  int unsigned ready_pct;
  aw_t aw_q[$];
  w_t w_q[$];
  ar_t ar_q[$];
  b_t b_rx[NumIds][$];
  r_t r_rx[NumIds][$];
  req_t req_q;
  int unsigned bursts_done;
  int unsigned bursts_aborted;
  int unsigned unexpected;
  int unsigned resets;
  bit in_reset;
  int unsigned w_waiting[NumIds];
  int unsigned r_waiting[NumIds];

  function new(virtual od_axi_slv_if vif);
    this.vif = vif;
    vif.req = '0;  // valids low before the first clock edge (in reset)
    valid_pct = 100;
    ready_pct = 100;
    req_q = '0;
    bursts_done = 0;
    bursts_aborted = 0;
    unexpected = 0;
    resets = 0;
    in_reset = 1'b1;
    void'($value$plusargs("axi_slv_valid=%d", valid_pct));
    void'($value$plusargs("axi_slv_ready=%d", ready_pct));
  endfunction

  // Number of bursts called and not yet answered.
  function int unsigned in_flight();
    int unsigned n;
    n = 0;
    for (int i = 0; i < NumIds; i++) n += w_waiting[i] + r_waiting[i];
    return n;
  endfunction

  function bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // One write burst of data.size() beats; returns the B response code.
  task write_burst(input logic [od_pkg::AXI_SLV_ID_W-1:0] id, input logic [31:0] addr,
                   input logic [2:0] size, input logic [1:0] burst, input logic [63:0] data[$],
                   input logic [7:0] strb[$], output logic [1:0] resp);
    aw_t aw;
    w_t w;
    b_t b;
    int unsigned epoch;
    wait (!in_reset);
    epoch = resets;
    aw = '0;
    aw.id = id;
    aw.addr = addr;
    aw.len = 8'(data.size() - 1);
    aw.size = size;
    aw.burst = burst;
    aw_q.push_back(aw);
    foreach (data[i]) begin
      w = '0;
      w.data = data[i];
      w.strb = strb[i];
      w.last = (i == data.size() - 1);
      w_q.push_back(w);
    end
    w_waiting[id]++;
    wait (b_rx[id].size() != 0 || resets != epoch);
    w_waiting[id]--;
    if (resets != epoch) begin
      resp = `OD_AXI_RESP_SLVERR;
      bursts_aborted++;
      return;
    end
    b = b_rx[id].pop_front();
    resp = b.resp;
    bursts_done++;
  endtask

  // One read burst of len + 1 beats; returns the data and the worst response code.
  task read_burst(input logic [od_pkg::AXI_SLV_ID_W-1:0] id, input logic [31:0] addr,
                  input logic [7:0] len, input logic [2:0] size, input logic [1:0] burst,
                  output logic [63:0] data[$], output logic [1:0] resp);
    ar_t ar;
    r_t r;
    int unsigned epoch;
    wait (!in_reset);
    epoch = resets;
    ar = '0;
    ar.id = id;
    ar.addr = addr;
    ar.len = len;
    ar.size = size;
    ar.burst = burst;
    ar_q.push_back(ar);
    data.delete();
    resp = `OD_AXI_RESP_OKAY;
    r_waiting[id]++;
    while (data.size() < int'(len) + 1) begin
      wait (r_rx[id].size() != 0 || resets != epoch);
      if (resets != epoch) break;
      r = r_rx[id].pop_front();
      data.push_back(r.data);
      if (r.resp > resp) resp = r.resp;
    end
    r_waiting[id]--;
    if (resets != epoch) begin
      data.delete();
      resp = `OD_AXI_RESP_SLVERR;
      bursts_aborted++;
      return;
    end
    bursts_done++;
  endtask

  task run();
    resp_t rsp;
    req_t d;
    // Valids low as soon as the reset falls, as the AXI specification asks of an interface in
    // reset (the clocked process below drives them from the next edge on).
    fork
      forever begin
        @(negedge vif.rst_ni);
        vif.req = '0;
      end
    join_none
    forever begin
      @(vif.cb);
      rsp = vif.cb.resp;
      if (vif.cb.rst_ni !== 1'b1) begin
        if (!in_reset) resets++;
        in_reset = 1'b1;
        aw_q.delete();
        w_q.delete();
        ar_q.delete();
        foreach (b_rx[i]) b_rx[i].delete();
        foreach (r_rx[i]) r_rx[i].delete();
        req_q = '0;
        vif.cb.req <= '0;
        continue;
      end
      in_reset = 1'b0;
      // Handshakes of this edge.
      if (req_q.aw_valid && rsp.aw_ready) void'(aw_q.pop_front());
      if (req_q.w_valid && rsp.w_ready) void'(w_q.pop_front());
      if (req_q.ar_valid && rsp.ar_ready) void'(ar_q.pop_front());
      if (req_q.b_ready && rsp.b_valid) begin
        if (w_waiting[rsp.b.id] == 0) unexpected++;
        b_rx[rsp.b.id].push_back(rsp.b);
      end
      if (req_q.r_ready && rsp.r_valid) begin
        if (r_waiting[rsp.r.id] == 0) unexpected++;
        r_rx[rsp.r.id].push_back(rsp.r);
      end
      // Next cycle: a valid that is up stays up with the same payload.
      d = req_q;
      d.aw_valid = (aw_q.size() != 0) && (req_q.aw_valid && !rsp.aw_ready ? 1'b1 :
                                          chance(valid_pct));
      d.w_valid = (w_q.size() != 0) && (req_q.w_valid && !rsp.w_ready ? 1'b1 :
                                        chance(valid_pct));
      d.ar_valid = (ar_q.size() != 0) && (req_q.ar_valid && !rsp.ar_ready ? 1'b1 :
                                          chance(valid_pct));
      if (aw_q.size() != 0) d.aw = aw_q[0];
      if (w_q.size() != 0) d.w = w_q[0];
      if (ar_q.size() != 0) d.ar = ar_q[0];
      d.b_ready = chance(ready_pct);
      d.r_ready = chance(ready_pct);
      req_q = d;
      vif.cb.req <= d;
    end
  endtask
endclass
