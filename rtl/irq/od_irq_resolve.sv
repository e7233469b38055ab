// od_irq_resolve: pipelined priority resolution of the interrupt controller.
//
// Picks, among the eligible sources, the one with the highest level; ties go to the lowest
// source number. Two register stages: in cycle t the sources are split into groups of
// GroupSize and each group's winner is registered (stage 1); in t+1 the group winners are
// reduced to one and registered (stage 2), so valid_o, id_o, level_o and data_o in cycle t+2
// describe the eligible set of cycle t. Stage 1 is a balanced tree of 4-bit compares and
// selects (3 levels); stage 2 compares every pair of group winners at once and selects the
// one that beats all others with a one-hot AND-OR (one compare level, so its wide selects do
// not sit behind a chain of compares). data_i is carried with each candidate (no adder, no
// second lookup), so data_o leaves a flop with the winner. With no eligible source every
// output is zero. Both stages reset to empty: the first two cycles present nothing.
module od_irq_resolve
  import od_pkg::*;
#(
  parameter int unsigned NumSrc = 64,
  parameter int unsigned IdW = 7,
  parameter int unsigned DataW = 31,
  localparam int unsigned GroupSize = 8,
  localparam int unsigned MaxGroups = 16
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // per candidate, in increasing source number: eligible in this cycle, its effective
  // priority, its source number (a constant) and the data carried with it
  input  logic [NumSrc-1:0]     eligible_i,
  input  logic [IRQ_PRIO_W-1:0] level_i    [NumSrc],
  input  logic [IdW-1:0]        id_i       [NumSrc],
  input  logic [DataW-1:0]      data_i     [NumSrc],
  // winner of the eligible set of two cycles before
  output logic                  valid_o,
  output logic [IdW-1:0]        id_o,
  output logic [IRQ_PRIO_W-1:0] level_o,
  output logic [DataW-1:0]      data_o
);

  localparam int unsigned NumGroups = (NumSrc + GroupSize - 1) / GroupSize;
  localparam int unsigned NumPadded = NumGroups * GroupSize;

  // One candidate of a reduction: an invalid candidate carries zero fields.
  typedef struct packed {
    logic                  valid;
    logic [IRQ_PRIO_W-1:0] level;
    logic [IdW-1:0]        id;
    logic [DataW-1:0]      data;
  } cand_t;

  // Of two candidates, the first one has the lower source number and wins a tie.
  function automatic cand_t pick2(input cand_t low, input cand_t high);
    if (low.valid && (!high.valid || (low.level >= high.level))) begin
      return low;
    end
    return high;
  endfunction

  // Balanced tree over the first size (a power of two) of up to MaxGroups candidates ordered
  // by source number.
  function automatic cand_t pick_tree(input cand_t [MaxGroups-1:0] cand, input int unsigned size);
    cand_t [MaxGroups-1:0] stage;
    stage = cand;
    for (int unsigned width = size / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        stage[k] = pick2(stage[2*k], stage[2*k+1]);
      end
    end
    return stage[0];
  endfunction

  // Of up to MaxGroups candidates ordered by source number, the first size ones: the one that
  // beats every other (a higher level, or the same level and a lower number), by all pairwise
  // compares in parallel and a one-hot AND-OR select; zero with no valid candidate.
  function automatic cand_t pick_matrix(input cand_t [MaxGroups-1:0] cand, input int unsigned size);
    logic [MaxGroups-1:0] win;
    cand_t                r;
    win = '0;
    for (int unsigned i = 0; i < size; i++) begin
      win[i] = cand[i].valid;
      for (int unsigned j = 0; j < size; j++) begin
        if (j < i) begin
          win[i] &= !cand[j].valid || (cand[i].level > cand[j].level);
        end else if (j > i) begin
          win[i] &= !cand[j].valid || (cand[i].level >= cand[j].level);
        end
      end
    end
    r = '0;
    for (int unsigned i = 0; i < size; i++) begin
      r |= win[i] ? cand[i] : '0;
    end
    return r;
  endfunction

  cand_t [NumPadded-1:0] src_cand;
  cand_t [MaxGroups-1:0] group_cand;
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
        src_cand[i].id = id_i[i];
        src_cand[i].data = data_i[i];
      end
    end
  end

  always_comb begin
    cand_t [MaxGroups-1:0] group_src;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_src = '0;
      group_src[GroupSize-1:0] = src_cand[g*GroupSize+:GroupSize];
      group_d[g] = pick_matrix(group_src, GroupSize);
    end
  end

  // Stage 2 inputs: the group winners, padded with invalid candidates.
  always_comb begin
    group_cand = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_cand[g] = group_q[g];
    end
    winner_d = pick_matrix(group_cand, NumGroups);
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
  assign data_o = winner_q.data;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((NumSrc < 1) || (NumGroups > MaxGroups) || ((1 << IdW) < NumSrc) || (DataW < 1))
      begin : gen_param_check
    $fatal(
        1,
        "od_irq_resolve: NumSrc must be 1..%0d and fit in IdW bits, DataW >= 1",
        GroupSize * MaxGroups
    );
  end

`ifdef OD_ASSERT_ON
  // An empty result carries zero fields.
  a_empty_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (valid_o || ((id_o == '0) && (level_o == '0) && (data_o == '0))));
  a_winner_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(winner_q)));
`endif

endmodule
