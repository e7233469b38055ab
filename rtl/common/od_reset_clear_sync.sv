// od_reset_clear_sync: the reset of another clock domain as a synchronous clear of clk_i.
//
// clr_o is high while src_rst_ni is low, as seen in the clk_i domain, and changes only at a
// clk_i edge: it rises on the second or third clk_i edge after src_rst_ni falls and falls on
// the fourth or fifth edge after src_rst_ni rises. Logic whose consumers the other domain's
// reset does not reset is cleared by it synchronously, never in the middle of a cycle. A low
// pulse of src_rst_ni of any length outside the own reset is seen: the od_reset_sync stage
// captures it asynchronously and holds it for at least one clk_i cycle, and od_sync brings
// that level into clk_i. rst_ni is the own reset of the clk_i domain (clr_o low in it; the
// flops clr_o clears reset with rst_ni). src_rst_ni must be free of glitches (the output of
// a reset synchronizer).
module od_reset_clear_sync (
  input  logic clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // reset of the other domain, asynchronous to clk_i
  input  logic src_rst_ni,
  // synchronous clear of the clk_i domain
  output logic clr_o
);

  logic src_rst_captured_n;
  logic src_rst_sync_n;

  // Asynchronous capture: low from the fall of src_rst_ni to the second clk_i edge after its
  // rise. Used only by the synchronizer below.
  od_reset_sync #(
    .Stages(2)
  ) u_capture (
    .clk_i  (clk_i),
    .rst_ni (src_rst_ni),
    .rst_no (src_rst_captured_n)
  );

  od_sync #(
    .Width      (1),
    .ResetValue (1'b1)
  ) u_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .d_i    (src_rst_captured_n),
    .q_o    (src_rst_sync_n)
  );

  assign clr_o = !src_rst_sync_n;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic [2:0] past_cnt_q;  // clk_i edges since the own reset, up to 4
  logic [3:0] src_hist_q;  // src_rst_ni sampled on the last four edges, [0] the latest
  logic       clr_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_cnt_q <= '0;
    end else if (past_cnt_q != 3'd4) begin
      past_cnt_q <= past_cnt_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    src_hist_q <= {src_hist_q[2:0], src_rst_ni};
    clr_prev_q <= clr_o;
  end

  // src_rst_ni sampled low on an edge: clr_o high two edges later.
  a_clear_follows_src_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((past_cnt_q != 3'd4) || src_hist_q[1] || clr_o));
  // clr_o falls only after src_rst_ni has been sampled high on the three edges before the
  // last.
  a_clear_ends_after_src_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((past_cnt_q != 3'd4) || !(clr_prev_q && !clr_o) || (src_hist_q[3:1] == 3'b111)));
`endif

endmodule
