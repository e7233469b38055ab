// od_ras: return-address stack of the fetch unit, Cfg.ras_depth entries in flops, kept twice.
//
// The speculative stack (entries, pointer and count) is moved by predictions in F2
// (spec_push_i on a predicted call, spec_pop_i on a predicted return); top_o and empty_o show
// its top, combinationally. The resolved stack is moved by branch resolution in E1
// (res_push_i with res_push_addr_i, the return address, on every resolved call; res_pop_i on
// every resolved return). On a redirect (restore_i, the registered redirect: the cycle after
// the resolution that redirects) the resolved stack, entries and pointers, including that
// cycle's resolution, is copied into the speculative one, so wrong-path pushes and pops are
// undone and never leave a wrong-path address under a resolved entry.
// The pointers wrap: a push onto a full stack overwrites the oldest entry; a pop of an empty
// stack leaves it empty. Updates are visible in the following cycle.
module od_ras
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // speculative side (F2)
  input  logic        spec_push_i,
  input  logic [31:1] spec_push_addr_i,
  input  logic        spec_pop_i,
  output logic [31:1] top_o,
  output logic        empty_o,
  // resolved side (E1) and restore (redirect)
  input  logic        res_push_i,
  input  logic [31:1] res_push_addr_i,
  input  logic        res_pop_i,
  input  logic        restore_i
);

  localparam int unsigned Depth = Cfg.ras_depth;
  localparam int unsigned PtrW = od_clog2(Depth);
  localparam int unsigned CntW = od_clog2(Depth + 1);

  logic [31:1]     spec_q  [Depth];  // speculative stack
  logic [31:1]     res_q   [Depth];  // resolved stack
  logic [PtrW-1:0] spec_ptr_q;   // next free position of the speculative stack
  logic [PtrW-1:0] spec_ptr_d;
  logic [CntW-1:0] spec_cnt_q;   // valid entries of the speculative stack, saturating at Depth
  logic [CntW-1:0] spec_cnt_d;
  logic [PtrW-1:0] res_ptr_q;
  logic [PtrW-1:0] res_ptr_d;
  logic [CntW-1:0] res_cnt_q;
  logic [CntW-1:0] res_cnt_d;

  assign top_o   = spec_q[spec_ptr_q - 1'b1];
  assign empty_o = (spec_cnt_q == '0);

  // ------------------------------------------------------------------------------------------
  // Resolved pointers
  // ------------------------------------------------------------------------------------------
  always_comb begin
    res_ptr_d = res_ptr_q;
    res_cnt_d = res_cnt_q;
    if (res_push_i) begin
      res_ptr_d = res_ptr_q + 1'b1;
      if (res_cnt_q != CntW'(Depth)) begin
        res_cnt_d = res_cnt_q + 1'b1;
      end
    end else if (res_pop_i && (res_cnt_q != '0)) begin
      res_ptr_d = res_ptr_q - 1'b1;
      res_cnt_d = res_cnt_q - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Speculative pointers: a restore overrides that cycle's prediction
  // ------------------------------------------------------------------------------------------
  always_comb begin
    spec_ptr_d = spec_ptr_q;
    spec_cnt_d = spec_cnt_q;
    if (restore_i) begin
      spec_ptr_d = res_ptr_d;
      spec_cnt_d = res_cnt_d;
    end else if (spec_push_i) begin
      spec_ptr_d = spec_ptr_q + 1'b1;
      if (spec_cnt_q != CntW'(Depth)) begin
        spec_cnt_d = spec_cnt_q + 1'b1;
      end
    end else if (spec_pop_i && (spec_cnt_q != '0)) begin
      spec_ptr_d = spec_ptr_q - 1'b1;
      spec_cnt_d = spec_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_ptr_q <= '0;
      spec_cnt_q <= '0;
      res_ptr_q  <= '0;
      res_cnt_q  <= '0;
    end else begin
      spec_ptr_q <= spec_ptr_d;
      spec_cnt_q <= spec_cnt_d;
      res_ptr_q  <= res_ptr_d;
      res_cnt_q  <= res_cnt_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entries. The resolved stack takes every resolved call's return address. A restore copies
  // it into the speculative stack, with the resolved push of the same cycle; it overrides that
  // cycle's prediction, which belongs to the dropped path.
  // ------------------------------------------------------------------------------------------
  for (genvar e = 0; e < Depth; e++) begin : gen_entry
    logic res_wr;
    assign res_wr = res_push_i && (res_ptr_q == PtrW'(e));

    always_ff @(posedge clk_i) begin
      if (res_wr) begin
        res_q[e] <= res_push_addr_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (restore_i) begin
        spec_q[e] <= res_wr ? res_push_addr_i : res_q[e];
      end else if (spec_push_i && (spec_ptr_q == PtrW'(e))) begin
        spec_q[e] <= spec_push_addr_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Depth < 2) || ((Depth & (Depth - 1)) != 0)) begin : gen_cfg_check
    $fatal(1, "od_ras: Cfg.ras_depth must be a power of two, at least 2");
  end

`ifdef OD_ASSERT_ON
  // One prediction per cycle: never a push and a pop together.
  a_spec_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(spec_push_i && spec_pop_i)));
  a_res_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(res_push_i && res_pop_i)));
  // A restore leaves the speculative stack equal to the resolved one, entries included.
  logic restore_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= restore_i;
    end
  end
  a_restore_ptr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!restore_q || ((spec_ptr_q == res_ptr_q) && (spec_cnt_q == res_cnt_q))));
  for (genvar e = 0; e < Depth; e++) begin : gen_assert_copy
    a_restore_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!restore_q || (spec_q[e] == res_q[e])));
  end
  a_spec_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (spec_cnt_q <= CntW'(Depth)));
  a_res_cnt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (res_cnt_q <= CntW'(Depth)));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): a push onto the full return
  // stack (overflow), a pop of the empty one, a restore after a redirect.
  c_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (spec_push_i && (spec_cnt_q == CntW'(Depth))));
  c_pop_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (spec_pop_i && empty_o));
  c_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (restore_i));
`endif

endmodule
