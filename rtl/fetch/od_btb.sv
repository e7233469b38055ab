// od_btb: branch target buffer of the fetch unit.
//
// Set-associative, Ways ways (2) and Cfg.btb_entries entries in flops. The set index is the
// fetch-line address bits just above the 64-bit line offset; the tag is every remaining
// line-address bit, so a hit never aliases another line. An entry describes one branch of a
// line: its target, its kind (conditional, jump, call, return) and the halfword offset within
// the line of the branch's last halfword, where the align unit cuts the line when the branch is
// predicted taken and from which the return address of a call is formed. Two branches of one
// line can be held in two ways; the fetch unit picks the first one predicted taken.
// Lookup: combinational from lookup_line_i (F1), one result per way; registered into F2.
// Update: from branch resolution (update_i, E1). A taken branch or jump writes the way that
// already holds it, else an invalid way, else the set's round-robin victim; a not-taken
// conditional branch leaves the table alone (the bimodal table predicts its direction). A
// 32-bit instruction that straddles two lines is allocated by the line of its last halfword
// (offset 0 of the next line). An update is visible to a lookup in the following cycle.
// Maintenance: inv_valid_i (the registered redirect's no_pred) and drop_valid_i (a registered
// F2 finding: no branch ends at the mark) each drop the entry of the line of their pc whose
// last halfword is at that pc; clear_i (FENCE.I's flush cycle) clears every valid bit at the
// end of the cycle and masks every hit in it; all win over an update in the same cycle.
module od_btb
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter int unsigned Ways = 2,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS)
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  // lookup (F1): line address of the fetch pc, combinational result per way
  input  logic [31:LineOffW]      lookup_line_i,
  output logic [Ways-1:0]         hit_o,
  output logic [Ways-1:0]         cond_o,     // conditional: direction from the bimodal table
  output logic [Ways-1:0]         call_o,     // call: push the return address
  output logic [Ways-1:0]         ret_o,      // return: target from the return stack
  output logic [HwIdxW-1:0]       last_o   [Ways],  // offset of the branch's last halfword
  output logic [31:1]             target_o [Ways],
  // update from branch resolution (E1)
  input  od_bp_update_t           update_i,
  // maintenance: drop the entry that marked inv_pc_i, clear the table
  input  logic                    inv_valid_i,
  input  logic [31:1]             inv_pc_i,
  input  logic                    drop_valid_i,  // drop the entry whose branch ends at drop_pc_i
  input  logic [31:1]             drop_pc_i,
  input  logic                    clear_i
);

  localparam int unsigned Sets = Cfg.btb_entries / Ways;
  localparam int unsigned SetW = od_clog2(Sets);
  localparam int unsigned WayW = od_clog2(Ways);
  localparam int unsigned TagLsb = LineOffW + SetW;

  typedef enum logic [1:0] {
    KIND_JUMP = 2'd0,  // JAL or JALR that is neither a call nor a return
    KIND_COND = 2'd1,
    KIND_CALL = 2'd2,
    KIND_RET  = 2'd3
  } btb_kind_e;

  // ------------------------------------------------------------------------------------------
  // Storage: valid bits and victim pointers are control state (reset); the rest is written
  // with an enable.
  // ------------------------------------------------------------------------------------------
  logic      [Ways-1:0] valid_q  [Sets];
  logic      [WayW-1:0] victim_q [Sets];
  logic    [31:TagLsb]  tag_q    [Sets][Ways];
  logic      [31:1]     target_q [Sets][Ways];
  btb_kind_e            kind_q   [Sets][Ways];
  logic    [HwIdxW-1:0] last_q   [Sets][Ways];

  // ------------------------------------------------------------------------------------------
  // Lookup
  // ------------------------------------------------------------------------------------------
  logic [SetW-1:0] lookup_set;

  assign lookup_set = lookup_line_i[TagLsb-1:LineOffW];

  for (genvar w = 0; w < Ways; w++) begin : gen_lookup
    btb_kind_e kind;
    assign kind        = kind_q[lookup_set][w];
    // In the clear's cycle no entry from before it predicts (clear_i is a flop).
    assign hit_o[w]    = valid_q[lookup_set][w] && !clear_i &&
                         (tag_q[lookup_set][w] == lookup_line_i[31:TagLsb]);
    assign cond_o[w]   = (kind == KIND_COND);
    assign call_o[w]   = (kind == KIND_CALL);
    assign ret_o[w]    = (kind == KIND_RET);
    assign last_o[w]   = last_q[lookup_set][w];
    assign target_o[w] = target_q[lookup_set][w];
  end

  // ------------------------------------------------------------------------------------------
  // Update: allocate on a taken branch or jump that lies within one line
  // ------------------------------------------------------------------------------------------
  logic              upd_straddle;
  logic [31:1]       upd_hw;       // address of the branch's last halfword
  logic              upd_alloc;
  logic [SetW-1:0]   upd_set;
  logic [HwIdxW-1:0] upd_last;
  btb_kind_e         upd_kind;
  logic [Ways-1:0]   upd_same;     // way already holds this branch
  logic [Ways-1:0]   upd_free;     // way is invalid
  logic [WayW-1:0]   upd_way;
  logic              upd_use_victim;

  // The entry belongs to the line of the branch's last halfword: for a 32-bit branch at the
  // last halfword of a line, offset 0 of the next line (the incrementer is on the E1 update
  // path only, which ends in the table's flops).
  assign upd_straddle = !update_i.compressed && (update_i.pc[LineOffW-1:1] == '1);
  assign upd_hw       = update_i.pc[31:1] + 31'(!update_i.compressed);
  assign upd_alloc    = update_i.valid && update_i.taken;
  assign upd_set      = upd_hw[TagLsb-1:LineOffW];
  assign upd_last     = upd_hw[LineOffW-1:1];

  always_comb begin
    if (update_i.is_ret) begin
      upd_kind = KIND_RET;
    end else if (update_i.is_call) begin
      upd_kind = KIND_CALL;
    end else if (update_i.is_cond) begin
      upd_kind = KIND_COND;
    end else begin
      upd_kind = KIND_JUMP;
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_upd_match
    assign upd_same[w] = valid_q[upd_set][w] &&
                         (tag_q[upd_set][w] == upd_hw[31:TagLsb]) &&
                         (last_q[upd_set][w] == upd_last);
    assign upd_free[w] = !valid_q[upd_set][w];
  end

  // Way choice: the way holding the branch, else the lowest invalid way, else the victim.
  always_comb begin
    upd_way        = victim_q[upd_set];
    upd_use_victim = 1'b1;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (upd_free[w]) begin
        upd_way        = WayW'(w);
        upd_use_victim = 1'b0;
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (upd_same[w]) begin
        upd_way        = WayW'(w);
        upd_use_victim = 1'b0;
      end
    end
  end

  // Maintenance: the way of the invalidated line whose branch ends at the cut halfword, and
  // the way of the dropped entry.
  logic [SetW-1:0] inv_set;
  logic [Ways-1:0] inv_way;
  logic [SetW-1:0] drop_set;
  logic [Ways-1:0] drop_way;

  assign inv_set  = inv_pc_i[TagLsb-1:LineOffW];
  assign drop_set = drop_pc_i[TagLsb-1:LineOffW];
  for (genvar w = 0; w < Ways; w++) begin : gen_inv_match
    assign inv_way[w]  = inv_valid_i && (tag_q[inv_set][w] == inv_pc_i[31:TagLsb]) &&
                         (last_q[inv_set][w] == inv_pc_i[LineOffW-1:1]);
    assign drop_way[w] = drop_valid_i && (tag_q[drop_set][w] == drop_pc_i[31:TagLsb]) &&
                         (last_q[drop_set][w] == drop_pc_i[LineOffW-1:1]);
  end

  for (genvar s = 0; s < Sets; s++) begin : gen_set
    logic [Ways-1:0] valid_d;
    always_comb begin
      valid_d = valid_q[s];
      if (upd_alloc && (upd_set == SetW'(s))) begin
        valid_d[upd_way] = 1'b1;
      end
      if (inv_set == SetW'(s)) begin
        valid_d = valid_d & ~inv_way;
      end
      if (drop_set == SetW'(s)) begin
        valid_d = valid_d & ~drop_way;
      end
      if (clear_i) begin
        valid_d = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s]  <= '0;
        victim_q[s] <= '0;
      end else begin
        valid_q[s] <= valid_d;
        if (upd_alloc && (upd_set == SetW'(s)) && upd_use_victim) begin
          victim_q[s] <= victim_q[s] + 1'b1;
        end
      end
    end

    for (genvar w = 0; w < Ways; w++) begin : gen_way
      always_ff @(posedge clk_i) begin
        if (upd_alloc && (upd_set == SetW'(s)) && (upd_way == WayW'(w))) begin
          tag_q[s][w]    <= upd_hw[31:TagLsb];
          target_q[s][w] <= update_i.target[31:1];
          kind_q[s][w]   <= upd_kind;
          last_q[s][w]   <= upd_last;
        end
      end
    end
  end

  // Fields of the update that the table does not store.
  logic unused_update;
  assign unused_update = ^{update_i.pc[0], update_i.target[0], update_i.mispredict, upd_straddle};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Ways < 2) || ((Ways & (Ways - 1)) != 0)) begin : gen_ways_check
    $fatal(1, "od_btb: Ways must be a power of two, at least 2");
  end
  if ((Sets < 2) || ((Sets & (Sets - 1)) != 0) || ((Sets * Ways) != Cfg.btb_entries))
  begin : gen_cfg_check
    $fatal(1, "od_btb: Cfg.btb_entries must be a power of two, at least 2 * Ways");
  end

`ifdef OD_ASSERT_ON
  // A call and a return are exclusive by the return-stack rules (a return has rd = x0).
  a_upd_kind_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!update_i.valid || !(update_i.is_call && update_i.is_ret)));
  // A call or return is never a conditional branch.
  a_upd_cond_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!update_i.valid || !(update_i.is_cond && (update_i.is_call || update_i.is_ret))));
  // A straddling branch is entered at offset 0 of the line of its last halfword.
  a_alloc_straddle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(upd_alloc && upd_straddle) || (upd_last == '0)));
  // A branch is held in at most one way, so a lookup never sees two entries for one offset.
  a_same_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(upd_same)));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): lookup hit in each way, a
  // new entry, a replacement of the round-robin victim, a straddling branch, invalidation.
  c_hit_way0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (hit_o[0]));
  c_hit_way1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (hit_o[Ways-1]));
  c_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (upd_alloc && (upd_same == '0)));
  c_alloc_victim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (upd_alloc && upd_use_victim));
  c_alloc_straddle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (upd_alloc && upd_straddle));
  c_invalidate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (inv_valid_i));
  c_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (drop_way != '0));
  c_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (clear_i));
`endif

endmodule
