// od_axi_master_agent: drives od_top's AXI4 slave port (an external master reaching the TCMs).
//
// write_burst and read_burst run one burst each and may be called from parallel processes:
// the address channels take bursts in call order, W beats follow their AW in order, and
// responses are matched by ID (in order per ID, as AXI4 requires). Bursts FIXED, INCR and
// WRAP; the valid of each channel may be delayed at random (valid_pct) and B and R ready
// apply backpressure (ready_pct). Idle by default: nothing is driven until a burst is called.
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

  function new(virtual od_axi_slv_if vif);
    this.vif = vif;
    valid_pct = 100;
    ready_pct = 100;
    req_q = '0;
    bursts_done = 0;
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
    wait (b_rx[id].size() != 0);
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
    ar = '0;
    ar.id = id;
    ar.addr = addr;
    ar.len = len;
    ar.size = size;
    ar.burst = burst;
    ar_q.push_back(ar);
    data.delete();
    resp = `OD_AXI_RESP_OKAY;
    while (data.size() < int'(len) + 1) begin
      wait (r_rx[id].size() != 0);
      r = r_rx[id].pop_front();
      data.push_back(r.data);
      if (r.resp > resp) resp = r.resp;
    end
    bursts_done++;
  endtask

  task run();
    resp_t rsp;
    req_t d;
    forever begin
      @(vif.cb);
      rsp = vif.cb.resp;
      if (vif.cb.rst_ni !== 1'b1) begin
        req_q = '0;
        vif.cb.req <= '0;
        continue;
      end
      // Handshakes of this edge.
      if (req_q.aw_valid && rsp.aw_ready) void'(aw_q.pop_front());
      if (req_q.w_valid && rsp.w_ready) void'(w_q.pop_front());
      if (req_q.ar_valid && rsp.ar_ready) void'(ar_q.pop_front());
      if (req_q.b_ready && rsp.b_valid) b_rx[rsp.b.id].push_back(rsp.b);
      if (req_q.r_ready && rsp.r_valid) r_rx[rsp.r.id].push_back(rsp.r);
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
