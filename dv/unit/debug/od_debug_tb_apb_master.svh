// od_debug_tb_apb_master: APB master driver in the debug clock domain.
//
// xfer() waits 0 to 3 idle cycles (none in a quarter of the transfers, so transfers also follow
// each other back to back), drives the setup phase, then the access phase until pready, and
// returns the read data and pslverr. Outside a transfer the address, data, strobe and
// protection lines carry random values; in a transfer PPROT is the caller's. A reset of the
// debug domain abandons the transfer (aborted = 1). The driver counts the access cycles of
// each transfer for the timing report and fails the test when pready does not come within
// MaxCycles.
class od_debug_tb_apb_master;
  virtual od_debug_tb_apb_if vif;
  int unsigned last_cycles;
  // longest core-side work: a memory or register access, or the fall of halted after a resume
  localparam int unsigned MaxCycles = 2000;

  function new(virtual od_debug_tb_apb_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.req.psel <= 1'b0;
    vif.req.penable <= 1'b0;
    vif.req.paddr <= 16'($urandom());
    vif.req.pwrite <= 1'($urandom());
    vif.req.pwdata <= $urandom();
    vif.req.pstrb <= 4'($urandom());
    vif.req.pprot <= 3'($urandom());
  endfunction

  task xfer(input bit [15:0] addr, input bit write, input bit [31:0] wdata, input bit [3:0] strb,
            input bit [2:0] pprot, output bit [31:0] rdata, output bit err, output bit aborted);
    int unsigned gap;
    rdata = '0;
    err = 1'b0;
    aborted = 1'b0;
    gap = ($urandom_range(3) == 0) ? 0 : $urandom_range(3);
    repeat (gap) begin
      @(posedge vif.clk);
      idle();
    end
    if (!vif.rst_n) begin
      aborted = 1'b1;
      return;
    end
    vif.req.psel <= 1'b1;
    vif.req.penable <= 1'b0;
    vif.req.paddr <= addr;
    vif.req.pwrite <= write;
    vif.req.pwdata <= write ? wdata : $urandom();
    vif.req.pstrb <= strb;
    vif.req.pprot <= pprot;
    @(posedge vif.clk);
    if (!vif.rst_n) begin
      aborted = 1'b1;
      idle();
      return;
    end
    vif.req.penable <= 1'b1;
    last_cycles = 1;
    forever begin
      @(posedge vif.clk);
      last_cycles++;
      if (!vif.rst_n) begin
        aborted = 1'b1;
        idle();
        return;
      end
      if (vif.resp.pready) break;
      if (last_cycles > MaxCycles) $fatal(1, "FAIL: APB transfer to %h without pready", addr);
    end
    rdata = vif.resp.prdata;
    err = vif.resp.pslverr;
    idle();
  endtask
endclass
