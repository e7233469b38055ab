// od_tcm_port_arb: round-robin arbiter of two requesters of one TCM slave port.
//
// Combinational grant (od_arb_rr, N = 2), in the request cycle: on a conflict the requester
// that was not served last wins. The TCM's gnt is combinational and a requester it refused
// must hold its request; so a requester granted here but refused by the TCM (accept_i low)
// keeps the port in the next cycle: the arbiter then sees only it while it still requests. A
// withdrawn request drops this hold. Each requester that keeps its request is served after at
// most one accepted grant to the other once the TCM accepts it.
module od_tcm_port_arb (
  input  logic       clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic       rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // requests, one bit per requester
  input  logic [1:0] req_i,
  // the TCM granted the port this cycle
  input  logic       accept_i,
  // grant, one-hot
  output logic [1:0] gnt_o
);

  logic [1:0] held;
  logic [1:0] arb_req;
  logic [1:0] lock_q;
  logic [1:0] lock_d;

  assign held = lock_q & req_i;
  assign arb_req = (held != '0) ? held : req_i;

  od_arb_rr #(
    .N(2)
  ) u_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arb_req),
    .accept_i (accept_i),
    .gnt_o    (gnt_o)
  );

  assign lock_d = accept_i ? '0 : gnt_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
    end else begin
      lock_q <= lock_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // One-hot grant, only to a requester, and a grant whenever one requests.
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(gnt_o)));
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt_o & ~req_i) == '0));
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((req_i == '0) || (gnt_o != '0)));
  // A requester the TCM refused and that still requests is granted again.
  a_refused_keeps_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((held == '0) || (gnt_o == held)));
`endif

endmodule
