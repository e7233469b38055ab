// od_fifo: synchronous FIFO of Depth entries of dtype with valid/ready on both sides.
//
// Input: a push happens in a cycle with in_valid_i && in_ready_o; in_ready_o is low only
// while the FIFO holds Depth entries (it does not depend on out_ready_i, so no combinational
// path crosses the FIFO). Output: out_valid_o is high while the FIFO holds an entry and
// out_data_o is the oldest one; a pop happens with out_valid_o && out_ready_i. A pushed entry
// can be popped from the next cycle (latency 1, no fall-through). usage_o is the number of
// entries held. flush_i empties the FIFO at the end of the cycle; it takes precedence over
// a push and a pop in the same cycle (a word pushed in the flush cycle is dropped). The
// storage is a register array without reset, addressed by read and write pointers.
module od_fifo #(
  parameter int unsigned Depth = 2,
  parameter type dtype = logic,
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CntW = $clog2(Depth + 1)
) (
  input  logic            clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic            rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // control: discard every entry
  input  logic            flush_i,
  // input side
  input  logic            in_valid_i,
  output logic            in_ready_o,
  input  dtype            in_data_i,
  // output side
  output logic            out_valid_o,
  input  logic            out_ready_i,
  output dtype            out_data_o,
  // status: entries held
  output logic [CntW-1:0] usage_o
);

  localparam logic [CntW-1:0] FullCount = CntW'(Depth);
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);

  dtype            mem_q   [Depth];
  logic [PtrW-1:0] wptr_q;
  logic [PtrW-1:0] wptr_d;
  logic [PtrW-1:0] rptr_q;
  logic [PtrW-1:0] rptr_d;
  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_d;
  logic            push;
  logic            pop;

  if (Depth < 1) begin : gen_depth_check
    $fatal(1, "od_fifo: Depth must be at least 1");
  end

  assign in_ready_o = (count_q != FullCount);
  assign out_valid_o = (count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // Pointers wrap from Depth-1 to 0 (Depth need not be a power of two).
  always_comb begin
    wptr_d = wptr_q;
    if (flush_i) begin
      wptr_d = '0;
    end else if (push) begin
      wptr_d = (wptr_q == LastPtr) ? '0 : wptr_q + 1'b1;
    end
  end

  always_comb begin
    rptr_d = rptr_q;
    if (flush_i) begin
      rptr_d = '0;
    end else if (pop) begin
      rptr_d = (rptr_q == LastPtr) ? '0 : rptr_q + 1'b1;
    end
  end

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_d;
      rptr_q  <= rptr_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wptr_q] <= in_data_i;
    end
  end

  assign out_data_o = mem_q[rptr_q];
  assign usage_o = count_q;

`ifdef OD_ASSERT_ON
  logic            out_hold_q;
  dtype            out_data_prev_q;
  logic [  PtrW:0] wptr_sum;
  logic [PtrW-1:0] wptr_expected;

  // Previous-cycle state for the stability checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_hold_q <= 1'b0;
    end else begin
      out_hold_q <= out_valid_o && !out_ready_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_prev_q <= out_data_o;
  end

  // The write pointer leads the read pointer by the entry count, modulo Depth.
  assign wptr_sum = (PtrW + 1)'(rptr_q) + (PtrW + 1)'(count_q);
  assign wptr_expected = (wptr_sum >= (PtrW + 1)'(Depth)) ?
                         PtrW'(wptr_sum - (PtrW + 1)'(Depth)) : PtrW'(wptr_sum);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(count_q) <= Depth));
  a_ptr_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((32'(wptr_q) < Depth) && (32'(rptr_q) < Depth)));
  a_ptr_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wptr_q == wptr_expected));
  // No push into a full FIFO unless an entry leaves in the same cycle.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(push && (count_q == FullCount)) || pop));
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pop || (count_q != '0)));
  // An offered entry stays offered and unchanged until it is taken or flushed.
  a_out_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!out_hold_q || out_valid_o));
  a_out_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!out_hold_q || (out_data_o == out_data_prev_q)));
`endif

endmodule
