// od_bht: bimodal branch-direction table of the fetch unit.
//
// Cfg.bht_entries 2-bit saturating counters in flops (values 0..1 predict not taken, 2..3
// taken; reset to weakly not taken). A counter is indexed by the halfword address of the
// branch's LAST halfword, pc bits [log2(entries):1] of that halfword, so the four counters of
// one fetch line form one row and the row is read in F1 before the branch offset is known.
// Lookup: combinational; taken_o holds the predicted direction (counter bit 1) of the four
// halfword offsets of lookup_line_i, and the fetch unit selects one in F2 with the BTB entry's
// last-halfword offset.
// Update: from branch resolution (update_i, E1), for conditional branches only; visible to a
// lookup in the following cycle.
module od_bht
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned HwIdxW = $clog2(FETCH_HALFWORDS),
  localparam int unsigned CtrW = 2
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  // lookup (F1)
  input  logic [31:LineOffW]                    lookup_line_i,
  output logic [FETCH_HALFWORDS-1:0]            taken_o,
  // update from branch resolution (E1)
  input  od_bp_update_t                         update_i
);

  localparam int unsigned Entries = Cfg.bht_entries;
  localparam int unsigned IdxW = od_clog2(Entries);
  localparam int unsigned RowW = IdxW - HwIdxW;
  localparam logic [CtrW-1:0] CtrWeakNotTaken = 2'b01;
  localparam logic [CtrW-1:0] CtrMax = 2'b11;

  logic [CtrW-1:0] ctr_q [Entries];
  logic [CtrW-1:0] ctr_d;

  // ------------------------------------------------------------------------------------------
  // Lookup: one row of FETCH_HALFWORDS counters
  // ------------------------------------------------------------------------------------------
  logic [RowW-1:0] lookup_row;

  assign lookup_row = lookup_line_i[LineOffW+RowW-1:LineOffW];

  for (genvar h = 0; h < FETCH_HALFWORDS; h++) begin : gen_row
    logic [CtrW-1:0] ctr;
    assign ctr        = ctr_q[{lookup_row, HwIdxW'(h)}];
    assign taken_o[h] = ctr[CtrW-1];
  end

  // ------------------------------------------------------------------------------------------
  // Update: saturating increment on taken, decrement on not taken
  // ------------------------------------------------------------------------------------------
  logic            upd_en;
  logic [IdxW-1:0] upd_idx;
  logic [CtrW-1:0] upd_ctr;

  assign upd_en  = update_i.valid && update_i.is_cond;
  // Halfword address of the last halfword: one past the start for a 32-bit branch.
  assign upd_idx = update_i.pc[IdxW:1] + IdxW'(!update_i.compressed);
  assign upd_ctr = ctr_q[upd_idx];

  always_comb begin
    ctr_d = upd_ctr;
    if (update_i.taken && (upd_ctr != CtrMax)) begin
      ctr_d = upd_ctr + 1'b1;
    end else if (!update_i.taken && (upd_ctr != '0)) begin
      ctr_d = upd_ctr - 1'b1;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_ctr
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctr_q[e] <= CtrWeakNotTaken;
      end else if (upd_en && (upd_idx == IdxW'(e))) begin
        ctr_q[e] <= ctr_d;
      end
    end
  end

  // Lookup uses line-address bits only up to the row index; the update uses only the index
  // bits of the pc.
  logic unused_bits;
  assign unused_bits = ^{lookup_line_i[31:LineOffW+RowW], update_i.pc[31:IdxW+1],
                         update_i.pc[0], update_i.target, update_i.is_call, update_i.is_ret,
                         update_i.mispredict};

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Entries < FETCH_HALFWORDS) || ((Entries & (Entries - 1)) != 0)) begin : gen_cfg_check
    $fatal(1, "od_bht: Cfg.bht_entries must be a power of two, at least one fetch line");
  end

`ifdef OD_ASSERT_ON
  // Only conditional branches train the table; a call or return is never conditional.
  a_upd_cond_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!upd_en || !(update_i.is_call || update_i.is_ret)));
`endif

endmodule
