// od_arb_rr_fv: formal harness of od_arb_rr.
//
// Instantiates od_arb_rr with one, two, three and four requesters on free requests and a free
// accept. The proof covers the assertions written in the arbiter: one-hot grant, grant only
// to a requester, a grant whenever one requests, the pointer moving only on an accepted
// grant, and a requester that keeps requesting served after at most N-1 accepted grants to
// others. Reset is asserted in the first cycle.
module od_arb_rr_fv (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       accept_i,
  input logic [3:0] req_i
);

  // Formal harness only: an initial value marks the first cycle, where reset is assumed.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  for (genvar n = 1; n <= 4; n++) begin : gen_n
    // The grant is checked by the assertions inside the arbiter only.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [n-1:0] gnt;
    /* verilator lint_on UNUSEDSIGNAL */

    od_arb_rr #(
      .N(n)
    ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i[n-1:0]),
      .accept_i(accept_i),
      .gnt_o   (gnt)
    );
  end

endmodule
