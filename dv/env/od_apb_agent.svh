// od_apb_agent: drives od_top's APB debug port in the debug clock domain.
//
// write and read each run one APB transfer: a set-up cycle (psel), then access cycles
// (penable) until pready; they return pslverr. Transfers from parallel callers are
// serialized. Idle by default: psel stays low until a transfer is called. pprot is the PPROT
// of every transfer (default: a debugger's secure, privileged data access, 0b001).
class od_apb_agent;
  typedef od_bus_pkg::od_apb_req_t req_t;
  typedef od_bus_pkg::od_apb_resp_t resp_t;

  virtual od_apb_if vif;
  bit busy;
  int unsigned transfers;
  logic [2:0] pprot;

  function new(virtual od_apb_if vif);
    this.vif = vif;
    vif.req = '0;  // PSEL low before the first clock edge (in reset)
    busy = 0;
    transfers = 0;
    pprot = 3'b001;
  endfunction

  task reset();
    vif.cb.req <= '0;
  endtask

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
    @(vif.cb);
    vif.cb.req <= req;
    @(vif.cb);
    req.penable = 1'b1;
    vif.cb.req <= req;
    do begin
      @(vif.cb);
      rsp = vif.cb.resp;
    end while (rsp.pready !== 1'b1);
    rdata = rsp.prdata;
    err = rsp.pslverr;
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
