// od_fifo_fv: formal harness of od_fifo.
//
// Checks a depth-2 and a depth-3 instance against a reference queue written as a shift
// register (entry 0 is the oldest): the valid flags, the usage count and the output word
// match the queue in every cycle, so words leave in the order they entered, none is lost and
// none is duplicated. The instances' own assertions (count bounds, no overflow or underflow,
// pointer consistency, output stability) are proved with them. Reset is asserted in the
// first cycle; every other input is free.
module od_fifo_fv (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       flush_i,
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

  for (genvar d = 2; d <= 3; d++) begin : gen_depth
    localparam int unsigned CntW = $clog2(d + 1);

    logic                 in_ready;
    logic                 out_valid;
    logic [     3:0]      out_data;
    logic [CntW-1:0]      usage;
    logic [   d-1:0][3:0] model_q;
    logic [CntW-1:0]      model_cnt_q;
    logic                 push;
    logic                 pop;

    od_fifo #(
      .Depth(d),
      .dtype(logic [3:0])
    ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .usage_o    (usage)
    );

    assign push = in_valid_i && in_ready;
    assign pop  = out_valid && out_ready_i;

    // Reference queue: a pop shifts every entry down by one; a push writes behind the last.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        model_cnt_q <= '0;
      end else if (flush_i) begin
        model_cnt_q <= '0;
      end else begin
        model_cnt_q <= model_cnt_q + CntW'(push) - CntW'(pop);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < d; i++) begin
        if (pop && (i + 1 < d)) begin
          model_q[i] <= model_q[i+1];
        end
      end
      if (push) begin
        model_q[32'(model_cnt_q)-(pop?1 : 0)] <= in_data_i;
      end
    end

    a_ready_model :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready == (32'(model_cnt_q) < d)));
    a_valid_model :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (out_valid == (model_cnt_q != '0)));
    a_usage_model :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (usage == model_cnt_q));
    a_data_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!out_valid || (out_data == model_q[0])));
  end

endmodule
