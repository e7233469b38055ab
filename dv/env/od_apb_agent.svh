// od_apb_agent: drives od_top's APB debug port in the debug clock domain.
//
// write and read each run one APB transfer: a set-up cycle (psel), then access cycles
// (penable) until pready; they return pslverr. Transfers from parallel callers are
// serialized. Idle by default: psel stays low until a transfer is called. pprot is the PPROT
// of every transfer (default: a debugger's secure, privileged data access, 0b001). The agent
// is the debug domain's APB master and is reset with it: a transfer in whose access phase the
// debug-domain reset (the interface's rst_ni) is sampled low ends there without a response
// (psel falls; err 1, aborted 1); aborted is 0 after a transfer that ended with PREADY.
class od_apb_agent;
  typedef od_bus_pkg::od_apb_req_t req_t;
  typedef od_bus_pkg::od_apb_resp_t resp_t;

  virtual od_apb_if vif;
  bit busy;
  bit aborted;
  int unsigned transfers;
  logic [2:0] pprot;

  function new(virtual od_apb_if vif);
    this.vif = vif;
    vif.req = '0;  // PSEL low before the first clock edge (in reset)
    busy = 0;
    aborted = 0;
    transfers = 0;
    pprot = 3'b001;
  endfunction

  // Idle at the start; then, while the debug-domain reset is asserted, the request is held idle
  // (PSEL low at once, whatever a transfer in progress drives).
  task reset();
    vif.cb.req <= '0;
    forever begin
      @(negedge vif.rst_ni);
      while (vif.rst_ni !== 1'b1) begin
        vif.req = '0;
        @(vif.req or vif.rst_ni);
      end
    end
  endtask

  // True at an edge in or after which the debug-domain reset was asserted.
  function bit in_reset();
    return vif.cb.rst_ni !== 1'b1 || vif.rst_ni !== 1'b1;
  endfunction

  task transfer(input bit write, input logic [od_pkg::APB_ADDR_W-1:0] addr,
                input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    req_t req;
    resp_t rsp;
    while (busy) @(vif.cb);
    busy = 1;
    req = '0;
    req.paddr = addr;
    req.pwrite = write;
    req.pwdata = wdata;
    req.pstrb = write ? 4'hF : 4'h0;
    req.pprot = pprot;
    req.psel = 1'b1;
    rsp = '0;
    aborted = 1'b0;
    @(vif.cb);
    if (in_reset()) aborted = 1'b1;
    else vif.cb.req <= req;
    if (!aborted) begin
      @(vif.cb);
      req.penable = 1'b1;
      if (in_reset()) aborted = 1'b1;
      else vif.cb.req <= req;
    end
    while (!aborted) begin
      @(vif.cb);
      rsp = vif.cb.resp;
      if (in_reset()) aborted = 1'b1;
      else if (rsp.pready === 1'b1) break;
    end
    rdata = rsp.prdata;
    err = aborted ? 1'b1 : rsp.pslverr;
    vif.cb.req <= '0;
    transfers++;
    busy = 0;
  endtask

  task write(input logic [od_pkg::APB_ADDR_W-1:0] addr, input logic [31:0] data, output bit err);
    logic [31:0] unused;
    transfer(1'b1, addr, data, unused, err);
  endtask

  task read(input logic [od_pkg::APB_ADDR_W-1:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, data, err);
  endtask
endclass
