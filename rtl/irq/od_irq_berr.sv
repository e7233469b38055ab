// od_irq_berr: bus-error status of the interrupt controller (IC_BERR and IC_BERR_ADDR).
//
// err_i is a one-cycle pulse per failed write from the bus interface unit, with err_addr_i
// the write's address, in the clk_i domain. flag_o (IC_BERR.FLAG, the pending bit of the
// bus-error source) is set at the end of a cycle with err_i and cleared at the end of a cycle
// with clear_i (an IC_BERR write with bit 0 set) and no err_i: an error wins over a clear in
// the same cycle. addr_o (IC_BERR_ADDR) takes err_addr_i at the end of a cycle with err_i in
// which the flag is clear or being cleared, so it holds the first failing address since the
// flag was last clear; later errors while the flag is set keep it. Latency: an err_i pulse in
// cycle c0 shows in flag_o and addr_o in c1. Reset: flag_o = 0, addr_o = 0.
module od_irq_berr (
  input  logic        clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic        rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // failed write from the bus interface unit
  input  logic        err_i,
  input  logic [31:0] err_addr_i,
  // write-1-to-clear of the flag, performed in this cycle
  input  logic        clear_i,
  // status
  output logic        flag_o,
  output logic [31:0] addr_o
);

  logic        flag_q;
  logic        flag_d;
  logic [31:0] addr_q;
  logic        capture;

  assign flag_d = err_i || (flag_q && !clear_i);
  assign capture = err_i && (!flag_q || clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= 1'b0;
    end else begin
      flag_q <= flag_d;
    end
  end

  // Software reads the address, so it is reset like the flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q <= '0;
    end else if (capture) begin
      addr_q <= err_addr_i;
    end
  end

  assign flag_o = flag_q;
  assign addr_o = addr_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic err_q;
  logic capture_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
      capture_q <= 1'b0;
    end else begin
      err_q <= err_i;
      capture_q <= capture;
    end
  end

  // An error is never lost: the flag is set in the cycle after it.
  a_error_sets_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!err_q || flag_q));
  // The address changes only by a capture, which needs an error.
  a_capture_needs_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!capture || err_i));
  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown({flag_q, capture_q})));
`endif

endmodule
