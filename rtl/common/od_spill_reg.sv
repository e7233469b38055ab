// od_spill_reg: two-entry spill register that cuts the valid, ready and data paths.
//
// out_valid_o and out_data_o come straight from the output entry register; in_ready_o comes
// from the full flag of the spill entry. A word pushed (in_valid_i && in_ready_o) into an
// empty register, or while the output entry is popped (out_valid_o && out_ready_i), goes to
// the output entry and is offered from the next cycle; a word pushed while the output entry
// is held goes to the spill entry, which refills the output entry when that is popped. Full
// throughput of one word per cycle; latency one cycle. The data registers have no reset.
module od_spill_reg #(
  parameter type dtype = logic
) (
  input  logic clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // input side
  input  logic in_valid_i,
  output logic in_ready_o,
  input  dtype in_data_i,
  // output side
  output logic out_valid_o,
  input  logic out_ready_i,
  output dtype out_data_o
);

  logic out_full_q;
  logic out_full_d;
  logic out_load;
  dtype out_data_q;
  dtype out_data_d;
  logic spill_full_q;
  logic spill_full_d;
  logic spill_load;
  dtype spill_data_q;
  logic push;
  logic pop;

  assign in_ready_o = !spill_full_q;
  assign out_valid_o = out_full_q;
  assign out_data_o = out_data_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // The output entry loads the spill entry when one is held, else the input word; the spill
  // entry loads the input word when it arrives while the output entry is held.
  always_comb begin
    out_load   = 1'b0;
    out_data_d = in_data_i;
    spill_load = 1'b0;
    if (spill_full_q) begin
      out_load   = pop;
      out_data_d = spill_data_q;
    end else if (push) begin
      out_load   = !out_full_q || pop;
      spill_load = out_full_q && !pop;
    end
  end

  always_comb begin
    out_full_d = out_full_q;
    if (out_load) begin
      out_full_d = 1'b1;
    end else if (pop) begin
      out_full_d = 1'b0;
    end
  end

  always_comb begin
    spill_full_d = spill_full_q;
    if (spill_load) begin
      spill_full_d = 1'b1;
    end else if (spill_full_q && pop) begin
      spill_full_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_full_q   <= 1'b0;
      spill_full_q <= 1'b0;
    end else begin
      out_full_q   <= out_full_d;
      spill_full_q <= spill_full_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= out_data_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spill_load) begin
      spill_data_q <= in_data_i;
    end
  end

`ifdef OD_ASSERT_ON
  logic out_hold_q;
  dtype out_data_prev_q;

  // Previous-cycle state for the stability checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= out_valid_o && !out_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_prev_q <= out_data_o;
  end

  // The spill entry is only held behind a held output entry.
  a_spill_behind_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!spill_full_q || out_full_q));
  // An offered word stays offered and unchanged until it is taken.
  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_hold_q || out_valid_o));
  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!out_hold_q || (out_data_o == out_data_prev_q)));
`endif

endmodule
