// od_pulse_cdc: crossing of single-cycle pulses from the src clock domain to the dst domain.
//
// Each src_pulse_i cycle flips a toggle flop in the src domain; od_sync brings the toggle
// into the dst domain, where a change of the synchronized level gives one dst_pulse_o cycle,
// two to three dst_clk_i edges after the source edge. Two source pulses must be at least
// three dst_clk_i periods plus one src_clk_i period apart, or they merge or are lost. Both
// domains must be reset together (the toggles restart at 0).
module od_pulse_cdc (
  // source domain
  input  logic src_clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic src_rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic src_pulse_i,
  // destination domain
  input  logic dst_clk_i,
  input  logic dst_rst_ni,
  output logic dst_pulse_o
);

  logic src_toggle_q;
  logic dst_toggle;
  logic dst_toggle_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  od_sync #(
    .Width     (1),
    .ResetValue(1'b0)
  ) u_sync (
    .clk_i (dst_clk_i),
    .rst_ni(dst_rst_ni),
    .d_i   (src_toggle_q),
    .q_o   (dst_toggle)
  );

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_toggle_q <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle;
    end
  end

  assign dst_pulse_o = dst_toggle ^ dst_toggle_q;

`ifdef OD_ASSERT_ON
  logic src_pulse_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_pulse_q <= 1'b0;
    end else begin
      src_pulse_q <= src_pulse_i;
    end
  end

  // Pulses in consecutive source cycles cancel in the toggle and are lost.
  a_src_pulse_spacing :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni) (!src_pulse_q || !src_pulse_i));
`endif

endmodule
