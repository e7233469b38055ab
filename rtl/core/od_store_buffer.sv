// od_store_buffer: in-order store buffer between the LSU and the X and Y DTCMs.
//
// Cfg.sb_entries entries (a power of two) of one 32-bit word each: target TCM, word address,
// byte enables and lane-aligned data. An entry is allocated in E1 (alloc_i), marked committed
// when its store retires at W (commit_i, always the oldest uncommitted entry) and drained to
// its TCM in program order from the head once committed (drain_valid_o until drain_ack_i).
// squash_i (a flush at W) drops every entry that is not committed after this cycle's commit;
// committed entries always drain. Allocation and squash never fall in the same cycle.
// Forwarding (Lookups ports lookup_*[k], one per word a load touches: the two words of the
// (X) access and the two words of the Y half of a dual load; combinational, E1, registered by
// the LSU into E2): lookup_cover_o gives the requested bytes that a valid entry of the same
// TCM and word writes, lookup_wdata_o each such byte from the youngest of those entries. The
// LSU takes every other byte from the DTCM, so full and partial coverage are alike.
// Status: empty_o, full_o and almost_full_o (one entry free or none), registered.
module od_store_buffer
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter int unsigned Lookups = 4
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // allocation, E1
  input  logic        alloc_i,
  input  logic        alloc_tcm_i,     // 0: X DTCM, 1: Y DTCM
  input  logic [29:0] alloc_waddr_i,   // byte address [31:2]
  input  logic [3:0]  alloc_be_i,
  input  logic [31:0] alloc_wdata_i,   // lane aligned
  // commit and squash, W
  input  logic        commit_i,
  input  logic        squash_i,
  // drain of the oldest committed entry
  output logic        drain_valid_o,
  output logic        drain_tcm_o,
  output logic [29:0] drain_waddr_o,
  output logic [3:0]  drain_be_o,
  output logic [31:0] drain_wdata_o,
  input  logic        drain_ack_i,
  // load forwarding, E1: one port per word
  input  logic        lookup_tcm_i     [Lookups],
  input  logic [29:0] lookup_waddr_i   [Lookups],
  input  logic [3:0]  lookup_be_i      [Lookups],
  output logic [3:0]  lookup_cover_o   [Lookups],  // requested bytes an entry writes
  output logic [31:0] lookup_wdata_o   [Lookups],  // ... those bytes, youngest entry's
  // status
  output logic        empty_o,
  output logic        full_o,
  output logic        almost_full_o
);

  localparam int unsigned Entries = Cfg.sb_entries;
  localparam int unsigned IdxW = od_clog2(Entries);
  localparam int unsigned CntW = od_clog2(Entries + 1);
  localparam int unsigned CoverY = (Lookups > 2) ? 2 : Lookups - 1;  // the Y word's port

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [CntW-1:0] cnt_t;

  // ------------------------------------------------------------------------------------------
  // State: a circular buffer. count_q entries from head_q are valid; the first ccount_q of
  // them are committed.
  // ------------------------------------------------------------------------------------------
  idx_t        head_q;
  idx_t        head_d;
  idx_t        tail_q;
  idx_t        tail_d;
  cnt_t        count_q;
  cnt_t        count_d;
  cnt_t        ccount_q;
  cnt_t        ccount_d;
  logic        tcm_q   [Entries];
  logic [29:0] waddr_q [Entries];
  logic [3:0]  be_q    [Entries];
  logic [31:0] wdata_q [Entries];

  logic        drain_fire;
  idx_t        commit_idx;

  assign drain_valid_o = (ccount_q != '0);
  assign drain_fire = drain_valid_o && drain_ack_i;
  assign commit_idx = head_q + idx_t'(ccount_q);

  // ------------------------------------------------------------------------------------------
  // Pointers and counts
  // ------------------------------------------------------------------------------------------
  always_comb begin
    head_d = head_q + idx_t'(drain_fire);
    ccount_d = ccount_q + cnt_t'(commit_i) - cnt_t'(drain_fire);
    if (squash_i) begin
      // Uncommitted entries belong to instructions younger than the flush point.
      tail_d = commit_idx + idx_t'(commit_i);
      count_d = ccount_d;
    end else begin
      tail_d = tail_q + idx_t'(alloc_i);
      count_d = count_q + cnt_t'(alloc_i) - cnt_t'(drain_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      ccount_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      ccount_q <= ccount_d;
    end
  end

  // Entry payload: datapath, written at allocation only.
  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    always_ff @(posedge clk_i) begin
      if (alloc_i && (tail_q == idx_t'(e))) begin
        tcm_q[e] <= alloc_tcm_i;
        waddr_q[e] <= alloc_waddr_i;
        be_q[e] <= alloc_be_i;
        wdata_q[e] <= alloc_wdata_i;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Drain port: the head entry
  // ------------------------------------------------------------------------------------------
  assign drain_tcm_o = tcm_q[head_q];
  assign drain_waddr_o = waddr_q[head_q];
  assign drain_be_o = be_q[head_q];
  assign drain_wdata_o = wdata_q[head_q];

  // ------------------------------------------------------------------------------------------
  // Forwarding data: entries are visited from the oldest to the youngest so that the youngest
  // writer of each byte wins. The loop is over a fixed number of flop entries.
  // ------------------------------------------------------------------------------------------
  function automatic logic [31:0] lookup_data(input logic tcm, input logic [29:0] waddr);
    logic [31:0] data;
    data = '0;
    for (int unsigned k = 0; k < Entries; k++) begin
      idx_t idx;
      idx = head_q + idx_t'(k);
      if ((cnt_t'(k) < count_q) && (tcm_q[idx] == tcm) && (waddr_q[idx] == waddr)) begin
        for (int unsigned b = 0; b < 4; b++) begin
          if (be_q[idx][b]) begin
            data[8*b+:8] = wdata_q[idx][8*b+:8];
          end
        end
      end
    end
    return data;
  endfunction

  // Byte coverage, the per-byte select of the E2 merge: age plays no part, so each entry is
  // compared in place, qualified by its valid bit (formed from the registered head and count,
  // off the path of the late lookup address).
  logic [Entries-1:0] ent_valid;

  for (genvar e = 0; e < Entries; e++) begin : gen_ent_valid
    idx_t age;
    assign age = idx_t'(e) - head_q;
    assign ent_valid[e] = (cnt_t'(age) < count_q);
  end

  function automatic logic [3:0] lookup_cover(input logic tcm, input logic [29:0] waddr);
    logic [3:0] cov;
    cov = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_valid[e] && (tcm_q[e] == tcm) && (waddr_q[e] == waddr)) begin
        cov = cov | be_q[e];
      end
    end
    return cov;
  endfunction

  // The ports compare in parallel: each is a set of entry compares beside the others.
  for (genvar k = 0; k < Lookups; k++) begin : gen_lookup
    assign lookup_wdata_o[k] = lookup_data(lookup_tcm_i[k], lookup_waddr_i[k]);
    assign lookup_cover_o[k] = lookup_be_i[k] & lookup_cover(lookup_tcm_i[k], lookup_waddr_i[k]);
  end

  // ------------------------------------------------------------------------------------------
  // Status
  // ------------------------------------------------------------------------------------------
  assign empty_o = (count_q == '0);
  assign full_o = (count_q == cnt_t'(Entries));
  assign almost_full_o = (count_q >= cnt_t'(Entries - 1));

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if ((Entries < 2) || ((Entries & (Entries - 1)) != 0)) begin : gen_cfg_check
    $fatal(1, "od_store_buffer: Cfg.sb_entries must be a power of two of at least 2");
  end
  if (Lookups < 1) begin : gen_lookup_check
    $fatal(1, "od_store_buffer: at least one lookup port");
  end

`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // Occupancy never exceeds the size; committed entries are a prefix of the valid ones.
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q <= cnt_t'(Entries)));
  a_ccount_le_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ccount_q <= count_q));
  // Pointers and count agree.
  a_tail_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q == head_q + idx_t'(count_q)));
  // No allocation into a full buffer, no commit without an uncommitted entry.
  a_no_alloc_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!alloc_i || !full_o));
  a_commit_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!commit_i || (ccount_q < count_q)));
  a_no_alloc_squash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(alloc_i && squash_i)));
  // The drain port stays stable until accepted (in-order drain).
  a_drain_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_valid_o && !drain_ack_i) |=> (drain_valid_o && $stable(
      head_q
  )));
  a_ack_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!drain_ack_i || drain_valid_o));
  // Only requested bytes are reported covered.
  for (genvar k = 0; k < Lookups; k++) begin : gen_cover_check
    a_cover_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((lookup_cover_o[k] & ~lookup_be_i[k]) == '0));
  end
  // Cover points of the test plan (doc/test_plan.rst, make coverage): full, load forwarding
  // full and partial on the first port (the first word of a load) and the third (the Y word
  // of a dual load), drain refused, squash of uncommitted entries.
  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (full_o));
  c_fwd_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((lookup_be_i[0] != '0) && (lookup_cover_o[0] == lookup_be_i[0])));
  c_fwd_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((lookup_cover_o[0] != '0) && (lookup_cover_o[0] != lookup_be_i[0])));
  c_fwd2_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((lookup_be_i[CoverY] != '0) && (lookup_cover_o[CoverY] == lookup_be_i[CoverY])));
  c_fwd2_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ((lookup_cover_o[CoverY] != '0) && (lookup_cover_o[CoverY] != lookup_be_i[CoverY])));
  c_drain_blocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (drain_valid_o && !drain_ack_i));
  c_squash_uncommitted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (squash_i && (ccount_q < count_q)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
