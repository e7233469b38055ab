// od_arb_fixed: fixed-priority arbiter of N requesters; the lowest index wins.
//
// Combinational: gnt_o is one-hot (or zero when nothing requests) and selects the requesting
// bit of req_i with the lowest index, in the same cycle. There is no state; clk_i and rst_ni
// only clock the assertions.
module od_arb_fixed #(
  parameter int unsigned N = 4
) (
  // clock and reset of the assertions
  input  logic         clk_i,
  input  logic         rst_ni,
  // requests, one bit per requester
  input  logic [N-1:0] req_i,
  // grant, one-hot
  output logic [N-1:0] gnt_o
);

  if (N < 1) begin : gen_n_check
    $fatal(1, "od_arb_fixed: N must be at least 1");
  end

  // A request is granted when no lower index requests.
  always_comb begin
    logic lower_req;
    lower_req = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_o[i]  = req_i[i] && !lower_req;
      lower_req = lower_req || req_i[i];
    end
  end

`ifdef OD_ASSERT_ON
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt_o & (gnt_o - 1'b1)) == '0));
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt_o & ~req_i) == '0));
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(|req_i) || (|gnt_o)));
  // A granted requester has no requesting lower index.
  for (genvar i = 1; i < N; i++) begin : gen_prio_check
    a_gnt_priority :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!gnt_o[i] || (req_i[i-1:0] == '0)));
  end
`endif

endmodule
