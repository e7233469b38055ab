// od_spill_reg_fv: formal harness of od_spill_reg.
//
// Checks od_spill_reg against a two-entry reference queue written as a shift register
// (entry 0 is the oldest): in_ready, out_valid and the output word match the queue in every
// cycle, so words leave in order, none is lost and none is duplicated, and the ready and
// valid outputs follow only the held entries. The module's own assertions are proved with
// it. Reset is asserted in the first cycle; every other input is free.
module od_spill_reg_fv (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       in_valid_i,
  input logic [3:0] in_data_i,
  input logic       out_ready_i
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

  logic            in_ready;
  logic            out_valid;
  logic [3:0]      out_data;
  logic [1:0][3:0] model_q;
  logic [1:0]      model_cnt_q;
  logic            push;
  logic            pop;

  od_spill_reg #(
    .dtype(logic [3:0])
  ) u_spill_reg (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

  // Reference queue: a pop shifts the entries down by one; a push writes behind the last.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_cnt_q <= '0;
    end else begin
      model_cnt_q <= model_cnt_q + 2'(push) - 2'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      model_q[0] <= model_q[1];
    end
    if (push) begin
      model_q[32'(model_cnt_q)-(pop?1 : 0)] <= in_data_i;
    end
  end

  a_ready_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready == (model_cnt_q != 2'd2)));
  a_valid_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid == (model_cnt_q != 2'd0)));
  a_count_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (model_cnt_q <= 2'd2));
  a_data_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_valid || (out_data == model_q[0])));

endmodule
