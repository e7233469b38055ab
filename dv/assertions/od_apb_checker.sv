// od_apb_checker: APB protocol checker, concurrent assertions on one APB port (a monitor).
//
// Written from the AMBA APB Protocol Specification (APB4 and later): "Write transfers" and
// "Read transfers" (a transfer is a setup phase, PSEL high and PENABLE low, then access
// phases with PENABLE high until PREADY), "Write strobes" (PSTRB low in a read), "Protection
// unit support" (PPROT), "Error response" (PSLVERR sampled in the last access cycle) and
// "Operating states" (IDLE, SETUP, ACCESS). Checked: PENABLE only with PSEL; the cycle after
// a setup phase is an access phase; address, direction, write data, strobes and protection
// stable from the setup phase until PREADY; an access phase only after a setup phase or an
// access phase without PREADY; PENABLE low after the completing access cycle;
// PSTRB zero in a read; PSEL low in reset. MaxWait > 0: PREADY within MaxWait access cycles.
// Not checked: X values (Verilator is two-state). Latency: none; handshakes: none (inputs).
module od_apb_checker #(
  parameter type req_t = logic,
  parameter type resp_t = logic,
  parameter int unsigned MaxWait = 0  // access cycles before PREADY (0: not checked)
) (
  input logic  clk_i,
  input logic  rst_ni,
  input req_t  req_i,
  input resp_t resp_i
);

  logic        setup;    // setup phase
  logic        access;   // access phase
  logic        done;     // the access phase completes
  logic [31:0] wait_q;   // access cycles of the transfer so far

  assign setup = req_i.psel && !req_i.penable;
  assign access = req_i.psel && req_i.penable;
  assign done = access && resp_i.pready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= (access && !done) ? wait_q + 32'd1 : 32'd0;
    end
  end

  // The reset is the asynchronous reset of the counter and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (@(posedge clk_i) rst_ni || !req_i.psel)
  else $error("APB: PSEL high in reset");
  a_enable_sel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !req_i.penable || req_i.psel)
  else $error("APB: PENABLE without PSEL");
  a_access_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access |-> ($past(
      setup
  ) || $past(
      access && !resp_i.pready
  )))
  else $error("APB: an access phase without its setup phase");
  a_setup_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access)
  else $error("APB: the cycle after a setup phase is not an access phase");
  a_stable_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> ($stable(
      req_i.paddr
  ) && $stable(
      req_i.pwrite
  ) && $stable(
      req_i.pwdata
  ) && $stable(
      req_i.pstrb
  ) && $stable(
      req_i.pprot
  )))
  else $error("APB: address or control changed from setup to access");
  a_stable_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (access && !resp_i.pready) |=> (access && $stable(
      req_i.paddr
  ) && $stable(
      req_i.pwrite
  ) && $stable(
      req_i.pwdata
  ) && $stable(
      req_i.pstrb
  ) && $stable(
      req_i.pprot
  )))
  else $error("APB: transfer changed or ended before PREADY");
  a_enable_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !req_i.penable)
  else $error("APB: PENABLE still high after the completing access cycle");
  a_read_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(req_i.psel && !req_i.pwrite) || (req_i.pstrb == '0))
  else $error("APB: PSTRB not zero in a read");
  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (MaxWait == 0) || (wait_q < MaxWait))
  else $error("APB: no PREADY after %0d access cycles", wait_q);
  /* verilator lint_on SYNCASYNCNET */

  // Fields the checker does not read.
  logic unused_fields;
  assign unused_fields = ^{resp_i.prdata, resp_i.pslverr};

endmodule
