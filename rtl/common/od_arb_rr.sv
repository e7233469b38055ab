// od_arb_rr: round-robin arbiter of N requesters with a one-hot grant.
//
// Combinational grant: gnt_o selects, in the same cycle, the first requesting index at or
// above the priority pointer, wrapping to the lowest requesting index. accept_i tells that the
// granted requester was served this cycle; only then does the pointer move to the index
// after the granted one (a grant that is not accepted leaves the priority unchanged, so a
// requester that keeps its request cannot lose its turn). A requester that keeps requesting
// is granted and accepted after at most N-1 accepted grants to others. accept_i is ignored
// in a cycle without a grant. The pointer is held as a mask of the indices at or above it.
module od_arb_rr #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic         rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // requests, one bit per requester
  input  logic [N-1:0] req_i,
  // the granted requester was served this cycle
  input  logic         accept_i,
  // grant, one-hot
  output logic [N-1:0] gnt_o
);

  localparam int unsigned CntW = $clog2(N + 1);

  logic [N-1:0] prio_mask_q;
  logic [N-1:0] prio_mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;
  logic         advance;

  if (N < 1) begin : gen_n_check
    $fatal(1, "od_arb_rr: N must be at least 1");
  end

  assign masked_req = req_i & prio_mask_q;

  // Lowest requesting index at or above the pointer, and lowest requesting index overall.
  always_comb begin
    logic lower_masked;
    logic lower_plain;
    lower_masked = 1'b0;
    lower_plain  = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      masked_gnt[i] = masked_req[i] && !lower_masked;
      plain_gnt[i]  = req_i[i] && !lower_plain;
      lower_masked  = lower_masked || masked_req[i];
      lower_plain   = lower_plain || req_i[i];
    end
  end

  assign gnt_o   = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign advance = accept_i && (req_i != '0);

  // After an accepted grant the pointer moves to the index after the granted one: the mask
  // keeps the indices strictly above the grant (empty after the highest index, which wraps).
  always_comb begin
    logic lower_gnt;
    lower_gnt = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      prio_mask_d[i] = lower_gnt;
      lower_gnt = lower_gnt || gnt_o[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_mask_q <= '1;
    end else if (advance) begin
      prio_mask_q <= prio_mask_d;
    end
  end

`ifdef OD_ASSERT_ON
  logic            accepted_q;
  logic [   N-1:0] prio_mask_prev_q;
  logic [CntW-1:0] wait_q           [N];

  // Previous-cycle state for the pointer check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
      prio_mask_prev_q <= '1;
    end else begin
      accepted_q <= accept_i && (gnt_o != '0);
      prio_mask_prev_q <= prio_mask_q;
    end
  end

  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt_o & (gnt_o - 1'b1)) == '0));
  a_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((gnt_o & ~req_i) == '0));
  a_gnt_if_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(|req_i) || (|gnt_o)));
  // The priority moves only on an accepted grant.
  a_prio_on_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (accepted_q || (prio_mask_q == prio_mask_prev_q)));

  // Fairness: wait_q[i] counts the accepted grants to other requesters since requester i
  // started its current request. It never passes N-1, and at N-1 requester i is granted.
  for (genvar i = 0; i < N; i++) begin : gen_fair_check
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (gnt_o[i] && accept_i)) begin
        wait_q[i] <= '0;
      end else if (accept_i && (gnt_o != '0) && (wait_q[i] != CntW'(N))) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(wait_q[i]) < N));
    a_wait_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(req_i[i] && (32'(wait_q[i]) == N - 1)) || gnt_o[i]));
  end
`endif

endmodule
