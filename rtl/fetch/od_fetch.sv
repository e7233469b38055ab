// od_fetch: F1 and F2 of the front end, with branch prediction.
//
// F1: next-pc select, ITCM read request for the 64-bit line that holds pc, BTB and bimodal
// lookup. F2: the ITCM data returns and the line, with its prediction, is presented to the
// align unit (line_*_o, written into the fetch queue at the end of F2). A predicted-taken BTB
// hit in F2 loads the target into F1 for the next cycle and drops the sequential F1 fetch of
// its own cycle: one fetch bubble. A return takes its target from the return stack.
// Redirect: redirect_i.valid in cycle t loads redirect_i.pc into F1 for t+1 and drops the F1
// and F2 work of cycle t; the target line is presented in t+2 and its first instruction is in
// D in t+3. ITCM: itcm_req_o is held, unchanged, while gnt is low, until the fetch address is
// replaced by a redirect or a prediction; rdata arrives in the cycle after the grant. A pc
// outside the ITCM gives a line with line_fault_o and zero data, without a request.
// Fetch queue: F1 requests only when fq_count_i plus the line in F2 leaves room for one more,
// so a granted line always has a free entry. Start: no request before fetch_enable_i; the
// first request, for boot_addr_i, goes out one cycle after fetch_enable_i is first seen (its
// first instruction is in D three cycles after it); a redirect before that is ignored.
// Line to the align unit: line_pc_o is the pc of the first valid halfword; halfwords from its
// offset to line_last_o are valid; line_taken_o marks a predicted-taken branch ending at
// line_last_o with target line_target_o (line_last_o is the last offset otherwise).
module od_fetch
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS),
  localparam int unsigned FqCntW = od_clog2(Cfg.fq_lines + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // start-up
  input  logic                fetch_enable_i,
  input  logic [31:0]         boot_addr_i,
  // back end: redirect (mispredict from E1, trap entry and return from W) and resolution (E1)
  input  od_redirect_t        redirect_i,
  input  od_bp_update_t       bp_update_i,
  // ITCM read port: gnt in the request cycle, rdata in the next
  output tcm_req_t            itcm_req_o,
  input  tcm_rsp_t            itcm_rsp_i,
  // fetch line to the align unit (F2), and the fetch-queue occupancy it returns
  output logic                line_valid_o,
  output logic [31:0]         line_pc_o,
  output logic [FETCH_W-1:0]  line_data_o,
  output logic                line_fault_o,
  output logic                line_taken_o,
  output logic [HwIdxW-1:0]   line_last_o,
  output logic [31:0]         line_target_o,
  input  logic [FqCntW-1:0]   fq_count_i
);

  // Next-pc sources, one-hot, highest priority first.
  localparam int unsigned NpcBoot = 0;  // before the first fetch: boot address
  localparam int unsigned NpcRedirect = 1;  // back-end redirect
  localparam int unsigned NpcPredict = 2;  // predicted-taken branch in F2
  localparam int unsigned NpcSeq = 3;  // next sequential line after an F1 fetch
  localparam int unsigned NpcHold = 4;  // F1 stalls (no space, refused, disabled)
  localparam int unsigned NpcSrcs = 5;
  localparam int unsigned BtbWays = 2;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  // F1
  logic               started_q;
  logic               started_d;
  logic [31:1]        pc_q;
  logic [31:1]        pc_d;
  logic [31:1]        f1_seq_pc;
  logic               f1_active;
  logic               f1_in_itcm;
  logic               f1_space;
  logic               f1_req;
  logic               f1_advance;
  logic [NpcSrcs-1:0] npc_sel;
  // F1 lookups
  logic [BtbWays-1:0]                   btb_hit;
  logic [BtbWays-1:0]                   btb_cond;
  logic [BtbWays-1:0]                   btb_call;
  logic [BtbWays-1:0]                   btb_ret;
  logic [HwIdxW-1:0]                    btb_last   [BtbWays];
  logic [31:1]                          btb_target [BtbWays];
  logic [FETCH_HALFWORDS-1:0]           bht_taken;
  // F2 registers
  logic                                 f2_valid_q;
  logic                                 f2_valid_d;
  logic                                 f2_oor_q;    // outside the ITCM: no request was made
  logic [31:1]                          f2_pc_q;
  logic [BtbWays-1:0]                   f2_btb_hit_q;
  logic [BtbWays-1:0]                   f2_btb_cond_q;
  logic [BtbWays-1:0]                   f2_btb_call_q;
  logic [BtbWays-1:0]                   f2_btb_ret_q;
  logic [HwIdxW-1:0]                    f2_btb_last_q   [BtbWays];
  logic [31:1]                          f2_btb_target_q [BtbWays];
  logic [FETCH_HALFWORDS-1:0]           f2_bht_taken_q;
  // F2 prediction
  logic               f2_fault;
  logic [HwIdxW-1:0]  f2_first;
  logic [BtbWays-1:0] f2_way_taken;   // way predicts a taken branch at or after the fetch pc
  logic [BtbWays-1:0] f2_way_sel;     // one-hot: the first of them in the line
  logic               f2_taken;
  logic               f2_sel_call;
  logic               f2_sel_ret;
  logic [HwIdxW-1:0]  f2_sel_last;
  logic [31:1]        f2_sel_target;
  logic [31:1]        f2_target;
  logic [31:1]        f2_link;
  // return stack
  logic               ras_spec_push;
  logic               ras_spec_pop;
  logic [31:1]        ras_top;
  logic               ras_empty;
  logic [31:1]        res_link;

  // ------------------------------------------------------------------------------------------
  // F1: fetch request
  // ------------------------------------------------------------------------------------------
  assign f1_active  = started_q && fetch_enable_i;
  assign f1_in_itcm = od_in_region({pc_q, 1'b0}, Cfg.itcm_base, Cfg.itcm_bytes);
  // Room for this line counts the occupied entries and the line now in F2 (written at the end
  // of this cycle); entries freed by D this cycle are not counted, which keeps issue_count out
  // of this path.
  assign f1_space   = (32'(fq_count_i) + 32'(f2_valid_q)) < Cfg.fq_lines;
  assign f1_req     = f1_active && f1_space && f1_in_itcm;
  assign f1_advance = f1_active && f1_space && (!f1_in_itcm || itcm_rsp_i.gnt);
  assign f1_seq_pc  = {pc_q[31:LineOffW] + 1'b1, {(LineOffW - 1) {1'b0}}};

  always_comb begin
    itcm_req_o       = '0;
    itcm_req_o.req   = f1_req;
    itcm_req_o.we    = 1'b0;
    itcm_req_o.addr  = {pc_q[31:LineOffW], {LineOffW{1'b0}}};
    itcm_req_o.wdata = '0;
    itcm_req_o.be    = '1;
  end

  od_btb #(
    .Cfg (Cfg),
    .Ways(BtbWays)
  ) u_btb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_line_i (pc_q[31:LineOffW]),
    .hit_o         (btb_hit),
    .cond_o        (btb_cond),
    .call_o        (btb_call),
    .ret_o         (btb_ret),
    .last_o        (btb_last),
    .target_o      (btb_target),
    .update_i      (bp_update_i)
  );

  od_bht #(
    .Cfg(Cfg)
  ) u_bht (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_line_i (pc_q[31:LineOffW]),
    .taken_o       (bht_taken),
    .update_i      (bp_update_i)
  );

  // ------------------------------------------------------------------------------------------
  // F1: next pc. Sources in priority order; the hardware-loop back edge (loop start when the
  // F1 line holds the loop end) enters between the prediction and the sequential line.
  // ------------------------------------------------------------------------------------------
  always_comb begin
    npc_sel = '0;
    if (!started_q) begin
      npc_sel[NpcBoot] = 1'b1;
    end else if (redirect_i.valid) begin
      npc_sel[NpcRedirect] = 1'b1;
    end else if (f2_taken) begin
      npc_sel[NpcPredict] = 1'b1;
    end else if (f1_advance) begin
      npc_sel[NpcSeq] = 1'b1;
    end else begin
      npc_sel[NpcHold] = 1'b1;
    end
  end

  always_comb begin
    pc_d = ({31{npc_sel[NpcBoot]}} & boot_addr_i[31:1]) |
           ({31{npc_sel[NpcRedirect]}} & redirect_i.pc[31:1]) |
           ({31{npc_sel[NpcPredict]}} & f2_target) |
           ({31{npc_sel[NpcSeq]}} & f1_seq_pc) |
           ({31{npc_sel[NpcHold]}} & pc_q);
  end

  assign started_d = started_q || fetch_enable_i;

  // ------------------------------------------------------------------------------------------
  // F2: the line in F2 is dropped by a redirect; the F1 fetch of this cycle is dropped by a
  // redirect or by a predicted-taken branch in F2.
  // ------------------------------------------------------------------------------------------
  assign f2_valid_d = f1_advance && !redirect_i.valid && !f2_taken;

  assign f2_fault = f2_oor_q || (itcm_rsp_i.rvalid && itcm_rsp_i.err);
  assign f2_first = f2_pc_q[LineOffW-1:1];
  // A way predicts when its branch lies at or after the fetch pc in the line (an entry into
  // the line past the branch does not predict) and is unconditional or its counter says taken.
  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_pred
    logic dir_taken;
    assign dir_taken       = !f2_btb_cond_q[w] || f2_bht_taken_q[f2_btb_last_q[w]];
    assign f2_way_taken[w] = f2_valid_q && !f2_fault && f2_btb_hit_q[w] &&
                             (f2_btb_last_q[w] >= f2_first) && dir_taken;
  end

  // The first predicted-taken branch of the line wins; the lower way wins a tie.
  always_comb begin
    logic [HwIdxW-1:0] best_last;
    f2_way_sel = '0;
    best_last  = '1;
    for (int w = 0; w < BtbWays; w++) begin
      if (f2_way_taken[w] && ((f2_way_sel == '0) || (f2_btb_last_q[w] < best_last))) begin
        f2_way_sel = BtbWays'(1) << w;
        best_last  = f2_btb_last_q[w];
      end
    end
  end

  always_comb begin
    f2_sel_call   = 1'b0;
    f2_sel_ret    = 1'b0;
    f2_sel_last   = '0;
    f2_sel_target = '0;
    for (int w = 0; w < BtbWays; w++) begin
      f2_sel_call   = f2_sel_call || (f2_way_sel[w] && f2_btb_call_q[w]);
      f2_sel_ret    = f2_sel_ret || (f2_way_sel[w] && f2_btb_ret_q[w]);
      f2_sel_last   = f2_sel_last | ({HwIdxW{f2_way_sel[w]}} & f2_btb_last_q[w]);
      f2_sel_target = f2_sel_target | ({31{f2_way_sel[w]}} & f2_btb_target_q[w]);
    end
  end

  assign f2_taken  = |f2_way_sel;
  assign f2_target = (f2_sel_ret && !ras_empty) ? ras_top : f2_sel_target;
  // Return address of a predicted call: the halfword after the call's last halfword.
  assign f2_link   = {f2_pc_q[31:LineOffW], f2_sel_last} + 1'b1;

  assign line_valid_o  = f2_valid_q && !redirect_i.valid;
  assign line_pc_o     = {f2_pc_q, 1'b0};
  assign line_data_o   = f2_fault ? '0 : itcm_rsp_i.rdata;
  assign line_fault_o  = f2_fault;
  assign line_taken_o  = f2_taken;
  assign line_last_o   = f2_taken ? f2_sel_last : HwIdxW'(FETCH_HALFWORDS - 1);
  assign line_target_o = {f2_target, 1'b0};

  // ------------------------------------------------------------------------------------------
  // Return stack: speculative in F2, resolved from E1, restored on a redirect
  // ------------------------------------------------------------------------------------------
  assign ras_spec_push = f2_taken && f2_sel_call && !redirect_i.valid;
  assign ras_spec_pop  = f2_taken && f2_sel_ret && !redirect_i.valid;
  assign res_link      = bp_update_i.pc[31:1] + (bp_update_i.compressed ? 31'd1 : 31'd2);

  od_ras #(
    .Cfg(Cfg)
  ) u_ras (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .spec_push_i      (ras_spec_push),
    .spec_push_addr_i (f2_link),
    .spec_pop_i       (ras_spec_pop),
    .top_o            (ras_top),
    .empty_o          (ras_empty),
    .res_push_i       (bp_update_i.valid && bp_update_i.is_call),
    .res_pop_i        (bp_update_i.valid && bp_update_i.is_ret),
    .res_write_i      (bp_update_i.valid && bp_update_i.is_call && bp_update_i.mispredict),
    .res_write_addr_i (res_link),
    .restore_i        (redirect_i.valid)
  );

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      started_q  <= started_d;
      f2_valid_q <= f2_valid_d;
    end
  end

  // The pc is loaded from boot_addr_i before the first fetch, so it needs no reset value.
  always_ff @(posedge clk_i) begin
    pc_q <= pc_d;
  end

  always_ff @(posedge clk_i) begin
    if (f1_advance) begin
      f2_oor_q        <= !f1_in_itcm;
      f2_pc_q         <= pc_q;
      f2_btb_hit_q    <= btb_hit;
      f2_btb_cond_q   <= btb_cond;
      f2_btb_call_q   <= btb_call;
      f2_btb_ret_q    <= btb_ret;
      f2_btb_last_q   <= btb_last;
      f2_btb_target_q <= btb_target;
      f2_bht_taken_q  <= bht_taken;
    end
  end

  // Bit 0 of instruction addresses is always zero.
  logic unused_bits;
  assign unused_bits = ^{boot_addr_i[0], redirect_i.pc[0]};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if (Cfg.fq_lines < 2) begin : gen_cfg_check
    $fatal(1, "od_fetch: Cfg.fq_lines must be at least 2");
  end

`ifdef OD_ASSERT_ON
  a_npc_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot(npc_sel)));
  // No request before fetch is enabled, and none outside the ITCM.
  a_req_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!itcm_req_o.req || (started_q && fetch_enable_i)));
  a_req_in_itcm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!itcm_req_o.req || f1_in_itcm));
  a_req_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!itcm_req_o.req || !itcm_req_o.we));
  // A refused request is presented again with the same address unless a redirect or a
  // prediction replaced the fetch address, or fetch was disabled.
  logic        req_refused;
  logic        req_refused_q;
  logic [31:0] req_addr_q;
  assign req_refused = itcm_req_o.req && !itcm_rsp_i.gnt && !redirect_i.valid && !f2_taken;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_refused_q <= 1'b0;
      req_addr_q    <= '0;
    end else begin
      req_refused_q <= req_refused;
      req_addr_q    <= itcm_req_o.addr;
    end
  end
  a_req_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(req_refused_q && fetch_enable_i) || (itcm_req_o.req && (itcm_req_o.addr == req_addr_q))));
  // The ITCM returns data in the cycle after every grant.
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(f2_valid_q && !f2_oor_q) || itcm_rsp_i.rvalid));
  // The fetch queue never overflows: a line is presented only when an entry is free.
  a_fq_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_valid_o || (32'(fq_count_i) < Cfg.fq_lines)));
  a_fq_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(fq_count_i) <= Cfg.fq_lines));
  // A predicted-taken branch lies at or after the first valid halfword.
  a_taken_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!line_taken_o || (line_last_o >= line_pc_o[LineOffW-1:1])));
  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_assert
    a_btb_kind_excl :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!f2_valid_q || !f2_btb_hit_q[w] ||
         ($countones(
        {f2_btb_cond_q[w], f2_btb_call_q[w], f2_btb_ret_q[w]}
    ) <= 1)));
  end
  a_way_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(f2_way_sel)));
`endif

endmodule
