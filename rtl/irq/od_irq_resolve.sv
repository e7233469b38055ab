// od_irq_resolve: pipelined priority resolution of the interrupt controller.
//
// Picks, among the eligible sources, the one with the highest level; ties go to the lowest
// source number. Two register stages: in cycle t the sources are split into groups of
// GroupSize and each group's winner is registered (stage 1); in t+1 the group winners are
// reduced to one and registered (stage 2), so valid_o, id_o and level_o in cycle t+2 describe
// the eligible set of cycle t. Each reduction is a balanced tree of log2(GroupSize) levels of
// a 4-bit compare and a select. With no eligible source valid_o, id_o and level_o are zero.
// Both stages reset to empty, so the first two cycles after reset present nothing.
module od_irq_resolve
  import od_pkg::*;
#(
  parameter int unsigned NumSrc = 64,
  parameter int unsigned IdW = 6,
  localparam int unsigned GroupSize = 8
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // per source: eligible in this cycle, and its effective priority
  input  logic [NumSrc-1:0]     eligible_i,
  input  logic [IRQ_PRIO_W-1:0] level_i    [NumSrc],
  // winner of the eligible set of two cycles before
  output logic                  valid_o,
  output logic [IdW-1:0]        id_o,
  output logic [IRQ_PRIO_W-1:0] level_o
);

  localparam int unsigned NumGroups = (NumSrc + GroupSize - 1) / GroupSize;
  localparam int unsigned NumPadded = NumGroups * GroupSize;

  // One candidate of a reduction: an invalid candidate carries zero level and id.
  typedef struct packed {
    logic                  valid;
    logic [IRQ_PRIO_W-1:0] level;
    logic [IdW-1:0]        id;
  } cand_t;

  // Of two candidates, the first one has the lower source number and wins a tie.
  function automatic cand_t pick2(input cand_t low, input cand_t high);
    if (low.valid && (!high.valid || (low.level >= high.level))) begin
      return low;
    end
    return high;
  endfunction

  // Balanced tree over GroupSize candidates ordered by source number.
  function automatic cand_t pick_group(input cand_t [GroupSize-1:0] cand);
    cand_t [GroupSize-1:0] stage;
    stage = cand;
    for (int unsigned width = GroupSize / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        stage[k] = pick2(stage[2*k], stage[2*k+1]);
      end
    end
    return stage[0];
  endfunction

  cand_t [NumPadded-1:0] src_cand;
  cand_t [GroupSize-1:0] group_cand;
  cand_t [NumGroups-1:0] group_d;
  cand_t [NumGroups-1:0] group_q;
  cand_t                 winner_d;
  cand_t                 winner_q;

  // Stage 1 inputs: the sources, padded to whole groups with invalid candidates.
  always_comb begin
    src_cand = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (eligible_i[i]) begin
        src_cand[i].valid = 1'b1;
        src_cand[i].level = level_i[i];
        src_cand[i].id = IdW'(i);
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_d[g] = pick_group(src_cand[g*GroupSize+:GroupSize]);
    end
  end

  // Stage 2 inputs: the group winners, padded to one full group.
  always_comb begin
    group_cand = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_cand[g] = group_q[g];
    end
    winner_d = pick_group(group_cand);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      winner_q <= '0;
    end else begin
      group_q <= group_d;
      winner_q <= winner_d;
    end
  end

  assign valid_o = winner_q.valid;
  assign id_o = winner_q.id;
  assign level_o = winner_q.level;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((NumSrc < 1) || (NumGroups > GroupSize) || ((1 << IdW) < NumSrc)) begin : gen_param_check
    $fatal(1, "od_irq_resolve: NumSrc must be 1..%0d and fit in IdW bits", GroupSize * GroupSize);
  end

`ifdef OD_ASSERT_ON
  // The winner is a real source, and an empty result carries zero fields.
  a_winner_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!valid_o || (32'(id_o) < NumSrc)));
  a_empty_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_o || ((id_o == '0) && (level_o == '0))));
  a_winner_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(winner_q)));
`endif

endmodule
