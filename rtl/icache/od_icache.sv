// od_icache: instruction cache of the AXI fetch path, 2 ways of 32-byte lines, one fill buffer.
//
// Fetch side: the port list and handshake of od_fetch_axi. F1: f1_take_o = f1_want_i unless
// the cache reserved the cycle (a line write, an invalidate-by-address compare, a preload
// lookup, a debug read: flops). The lookup compares the tags of both ways (flops), checks
// their parity and the fill buffer's line, and reads both ways' data RAM rows. F2:
// f2_ready_o (a flop) says the word is there at the start of the cycle (a hit: one-cycle RAM
// latency; a fill-buffer word); f2_present_o adds the awaited beat of this cycle (bypass).
// Refill: one AXI INCR burst of four beats from flops in the cycle after the miss (or when the
// fill buffer is free), beats streamed into the buffer; the line is written in the cycle after
// the last beat. A redirect never stops a refill. Device words: single beats, never cached.
// Late results (hit, parity, compare) are written into flops as data only: LRU updates and
// valid clears are registered, applied one cycle later and forwarded to the lookups and victim
// choices of that cycle. Registers: od_icache_csr. Timing: instruction-cache page.
module od_icache
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type rd_req_t = od_icache_rd_req_t,
  parameter type rd_rsp_t = od_icache_rd_rsp_t,
  localparam int unsigned Ways = 2,
  localparam int unsigned Sets = (Cfg.icache_bytes >= 64) ? Cfg.icache_bytes / 64 : 2,
  localparam int unsigned IdxW = od_clog2(Sets),
  localparam int unsigned TagLo = 5 + IdxW,
  localparam int unsigned TagW = 32 - TagLo
) (
  input  logic               clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // the registered redirect: the F2 word is dropped at the end of the cycle
  input  logic               flush_i,
  // F1: the AXI fetch word F1 would take this cycle, its privilege, and the take
  input  logic               f1_want_i,
  input  logic [      31:3]  f1_line_i,
  input  logic               f1_priv_m_i,
  output logic               f1_take_o,
  // F2: data available from a flop, presented this cycle, data, bus error, parity error
  output logic               f2_ready_o,
  output logic               f2_present_o,
  output logic [FETCH_W-1:0] f2_data_o,
  output logic               f2_err_o,
  output logic               f2_perr_o,
  input  logic               f2_consume_i,
  // FENCE.I: invalidate all at the end of the cycle
  input  logic               fence_i_i,
  // registers 0x7C5-0x7CF, forwarded by the CSR unit
  input  logic               csr_we_i,
  input  logic [      11:0]  csr_addr_i,
  input  logic [      31:0]  csr_wdata_i,
  output logic [      31:0]  csr_rdata_o,
  // burst reads of the bus interface unit's fetch port
  output rd_req_t            biu_req_o,
  input  rd_rsp_t            biu_rsp_i,
  // events for the performance counters (registered)
  output logic               ev_hit_o,
  output logic               ev_miss_o,
  output logic               ev_refill_o
);

  localparam int unsigned SetHi = TagLo - 1;
  localparam int unsigned LineW = 256;
  localparam int unsigned Lanes = 8;

  if (Cfg.icache_bytes == 0) begin : gen_size_check
    $fatal(1, "od_icache: Cfg.icache_bytes is 0; the cache is not instantiated then");
  end
  if (Cfg.icache_ways != Ways) begin : gen_ways_check
    $fatal(1, "od_icache: the cache has 2 ways");
  end
  if ((Sets * 64 != Cfg.icache_bytes) || ((Sets & (Sets - 1)) != 0) || (Sets < 2)) begin
    : gen_sets_check
    $fatal(1, "od_icache: Cfg.icache_bytes / 64 must be a power of two of at least 2");
  end

  typedef logic [SetHi:5] set_t;
  typedef logic [TagW:0] tag_t;  // {even parity, tag}

  // a pending valid clear: applied at the end of the next cycle, forwarded meanwhile
  typedef struct packed {
    logic            v;
    set_t            set;
    logic [Ways-1:0] ways;
  } clr_t;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  // line state (flops, one generate block per set)
  tag_t              tags          [Sets][Ways];
  logic [  Ways-1:0] valids        [Sets];
  logic [  Ways-1:0] locks         [Sets];
  logic              lrus          [Sets];  // the set's least recently used way
  // registers
  logic              lockfill;
  logic              ctl_way;
  logic              invall;
  logic              unlockall;
  logic              invsw;
  set_t              invsw_set;
  logic              invsw_way;
  logic              inva;                  // invalidate-by-address compare this cycle
  logic [      31:5] inva_line;
  logic              pl_start;
  logic [      31:5] pl_first;
  logic [      31:5] pl_last;
  logic              dbg_start;
  logic              dbg_tag;
  logic              dbg_way;
  set_t              dbg_set;
  logic [       4:2] dbg_word;
  // lookup port
  logic              reserved;
  logic [      31:5] port_line;
  set_t              port_set;
  tag_t              port_tag_rd   [Ways];
  logic [  Ways-1:0] port_valid;
  logic [  Ways-1:0] port_tperr;
  logic [  Ways-1:0] port_match;
  logic              port_hit;
  logic              port_hit_way;
  logic              port_fill;
  logic              port_lru;
  logic [       2:0] port_victim;           // {alloc, lock, way}
  logic              f1_dev;
  logic              f1_start;
  // registered LRU update and valid clears
  logic              lru_upd_q;
  set_t              lru_set_q;
  logic              lru_way_q;             // the new LRU way
  clr_t              clr_a_q;
  clr_t              clr_a_d;
  clr_t              clr_b_q;
  clr_t              clr_b_d;
  // fill buffer
  logic              fill_active_q;
  logic              fill_active_d;
  logic              fill_load;
  logic [      31:5] fill_line_q;
  logic [       4:3] fill_word_q;
  logic              fill_dev_q;
  logic              fill_alloc_q;
  logic              fill_way_q;
  logic              fill_lock_q;
  logic              fill_pre_q;
  logic              fill_priv_q;
  logic              fill_kill_q;
  logic              fill_err_q;
  logic              fill_req_q;
  logic [       1:0] beat_cnt_q;
  logic [       3:0] beat_vld_q;
  logic [       3:0] beat_err_q;
  logic [FETCH_W-1:0] beat_q       [4];
  logic [       1:0] beat_idx;
  logic              beat_last;
  logic              write_q;               // the line write cycle
  logic              write_ok;              // ... writes a valid line
  logic              kill_now;
  // F2
  logic              f2_valid_q;
  logic [      31:3] f2_line_q;
  logic              f2_ram_q;              // the word comes from the data RAM (a hit)
  logic              f2_way_q;
  logic              f2_wait_q;             // a miss waiting for the fill buffer
  logic              f2_dev_q;
  logic              f2_priv_q;
  logic              f2_ready_q;
  logic              f2_ready_d;
  logic              f2_beat_now;
  logic              pend_start;
  logic [       2:0] pend_victim;
  logic [FETCH_W-1:0] f2_ram_word;
  logic [       1:0] f2_ram_chk;
  // data RAMs
  logic [  Ways-1:0] ram_req;
  set_t              ram_addr;
  logic [ LineW-1:0] ram_wdata;
  logic [ Lanes-1:0] ram_wcheck;
  logic [ LineW-1:0] ram_rdata     [Ways];
  logic [ Lanes-1:0] ram_rcheck    [Ways];
  // preload
  logic              pl_busy_q;
  logic              pl_fin_q;
  logic [      31:5] pl_line_q;
  logic              pl_look_q;
  logic              pl_exec;
  logic              pl_lock_q;
  set_t              pl_lock_set_q;
  logic              pl_fill;
  logic              pl_skip;
  // debug read
  logic              dbg_pend_q;
  logic              dbg_q;
  logic              dbg_exec;
  logic              dbg_rd_q;
  logic              dbg_done;
  logic [      31:0] dbg_data;
  // events
  logic              ev_hit_q;
  logic              ev_miss_q;
  logic              perr_q;
  logic              pl_err_q;
  logic              pl_skip_q;

  // Victim of a refill in a set: {alloc, lock the line, way}. Lock-on-fill takes the chosen
  // way unless it holds a valid locked line; otherwise the lowest invalid unlocked way, else
  // the LRU way if unlocked, else the other unlocked way; a fully locked set does not allocate.
  function automatic logic [2:0] victim(input logic [Ways-1:0] v, input logic [Ways-1:0] l,
                                        input logic lru, input logic lf, input logic way);
    if (lf) begin
      return (v[way] && l[way]) ? {2'b00, way} : {2'b11, way};
    end
    if (!l[0] && !v[0]) return 3'b100;
    if (!l[1] && !v[1]) return 3'b101;
    if (!l[lru]) return {2'b10, lru};
    if (!l[!lru]) return {2'b10, !lru};
    return 3'b000;
  endfunction

  // A valid bit as seen this cycle: pending clears are forwarded.
  function automatic logic [Ways-1:0] fwd_valid(input logic [Ways-1:0] v, input set_t s,
                                                input clr_t a, input clr_t b);
    logic [Ways-1:0] r;
    r = v;
    if (a.v && (a.set == s)) r = r & ~a.ways;
    if (b.v && (b.set == s)) r = r & ~b.ways;
    return r;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  od_icache_csr #(
    .IdxW(IdxW)
  ) u_csr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .csr_we_i    (csr_we_i),
    .csr_addr_i  (csr_addr_i),
    .csr_wdata_i (csr_wdata_i),
    .csr_rdata_o (csr_rdata_o),
    .lockfill_o  (lockfill),
    .way_o       (ctl_way),
    .invall_o    (invall),
    .unlockall_o (unlockall),
    .invsw_o     (invsw),
    .invsw_set_o (invsw_set),
    .invsw_way_o (invsw_way),
    .inva_o      (inva),
    .inva_line_o (inva_line),
    .pl_start_o  (pl_start),
    .pl_first_o  (pl_first),
    .pl_last_o   (pl_last),
    .dbg_start_o (dbg_start),
    .dbg_tag_o   (dbg_tag),
    .dbg_way_o   (dbg_way),
    .dbg_set_o   (dbg_set),
    .dbg_word_o  (dbg_word),
    .pl_busy_i   (pl_busy_q || pl_start),
    .pl_err_i    (pl_err_q),
    .pl_skip_i   (pl_skip_q),
    .perr_i      (perr_q),
    .dbg_busy_i  (dbg_start || dbg_pend_q || dbg_q || dbg_rd_q),
    .dbg_done_i  (dbg_done),
    .dbg_data_i  (dbg_data),
    .ev_hit_i    (ev_hit_q),
    .ev_miss_i   (ev_miss_q),
    .ev_refill_i (ev_refill_o)
  );

  // ------------------------------------------------------------------------------------------
  // F1: lookup port (the F1 word, or in a reserved cycle an invalidate, preload or debug set)
  // ------------------------------------------------------------------------------------------
  assign reserved  = write_q || inva || pl_look_q || dbg_q;
  assign f1_take_o = f1_want_i && !reserved;
  assign port_line = inva ? inva_line : (pl_look_q ? pl_line_q : f1_line_i[31:5]);
  assign port_set  = dbg_q && !inva && !pl_look_q ? dbg_set : port_line[SetHi:5];

  always_comb begin
    port_valid = fwd_valid(valids[port_set], port_set, clr_a_q, clr_b_q);
    for (int unsigned w = 0; w < Ways; w++) begin
      port_tag_rd[w] = tags[port_set][w];
      port_tperr[w]  = port_valid[w] && (^port_tag_rd[w]);
      port_match[w]  = port_valid[w] && !(^port_tag_rd[w]) &&
                       (port_tag_rd[w][TagW-1:0] == port_line[31:TagLo]);
    end
  end

  assign port_fill    = fill_active_q && !fill_dev_q && !fill_kill_q && !write_q &&
                        (fill_line_q == port_line);
  assign port_hit     = |port_match;
  assign port_hit_way = port_match[1];
  assign port_lru     = (lru_upd_q && (lru_set_q == port_set)) ? lru_way_q : lrus[port_set];
  assign port_victim  = victim(port_valid & ~port_tperr, locks[port_set], port_lru, lockfill,
                               ctl_way);
  assign f1_dev       = od_axi_device(f1_line_i[31:29]);
  assign f1_start     = f1_take_o && !fill_active_q && (f1_dev || (!port_hit && !port_fill));

  // ------------------------------------------------------------------------------------------
  // Preload: one line per lookup in a reserved cycle with the fill buffer free
  // ------------------------------------------------------------------------------------------
  assign pl_exec = pl_look_q && !inva && !fill_active_q && !(f2_valid_q && f2_wait_q);
  assign pl_skip = pl_exec && !od_axi_device(pl_line_q[31:29]) && !port_match[ctl_way] &&
                   port_valid[ctl_way] && !port_tperr[ctl_way] && locks[port_set][ctl_way];
  assign pl_fill = pl_exec && !od_axi_device(pl_line_q[31:29]) && !port_match[ctl_way] &&
                   !pl_skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pl_busy_q     <= 1'b0;
      pl_fin_q      <= 1'b0;
      pl_line_q     <= '0;
      pl_look_q     <= 1'b0;
      pl_lock_q     <= 1'b0;
      pl_lock_set_q <= '0;
      pl_skip_q     <= 1'b0;
    end else begin
      pl_lock_q     <= pl_exec && port_match[ctl_way];
      pl_lock_set_q <= port_set;
      pl_skip_q     <= pl_skip;
      pl_look_q     <= pl_busy_q && !pl_fin_q && !pl_look_q && !pl_exec && !fill_active_q &&
                       !(f2_valid_q && f2_wait_q);
      if (pl_start) begin
        pl_busy_q <= (pl_first <= pl_last);
        pl_fin_q  <= 1'b0;
        pl_line_q <= pl_first;
      end else if (pl_exec) begin
        pl_fin_q  <= (pl_line_q == pl_last);
        pl_line_q <= pl_line_q + 1'b1;
      end else if (pl_fin_q && !fill_active_q && !pl_lock_q) begin
        pl_busy_q <= 1'b0;
        pl_fin_q  <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Fill buffer
  // ------------------------------------------------------------------------------------------
  assign pend_start  = f2_valid_q && f2_wait_q && !flush_i && !fill_active_q;
  assign pend_victim = victim(fwd_valid(valids[f2_line_q[SetHi:5]], f2_line_q[SetHi:5],
                                        clr_a_q, clr_b_q), locks[f2_line_q[SetHi:5]],
                              (lru_upd_q && (lru_set_q == f2_line_q[SetHi:5])) ? lru_way_q :
                              lrus[f2_line_q[SetHi:5]], lockfill, ctl_way);
  // enables from flops and f1_want_i only; the late lookup result is data
  assign fill_load   = !fill_active_q && (f1_take_o || pend_start || pl_exec);
  assign beat_idx    = fill_dev_q ? fill_word_q : beat_cnt_q;
  assign beat_last   = biu_rsp_i.rvalid && biu_rsp_i.last;
  assign write_ok    = fill_alloc_q && !fill_kill_q && !fill_err_q;
  assign kill_now    = invall || fence_i_i ||
                       (invsw && fill_alloc_q && (invsw_set == fill_line_q[SetHi:5]) &&
                        (invsw_way == fill_way_q)) ||
                       (inva && (inva_line == fill_line_q));

  always_comb begin
    fill_active_d = fill_active_q;
    if (fill_load) begin
      fill_active_d = f1_take_o ? f1_start : (pend_start || pl_fill);
    end else if (write_q || (beat_last && fill_dev_q)) begin
      fill_active_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= 1'b0;
      fill_line_q   <= '0;
      fill_word_q   <= '0;
      fill_dev_q    <= 1'b0;
      fill_alloc_q  <= 1'b0;
      fill_way_q    <= 1'b0;
      fill_lock_q   <= 1'b0;
      fill_pre_q    <= 1'b0;
      fill_priv_q   <= 1'b0;
      fill_kill_q   <= 1'b0;
      fill_err_q    <= 1'b0;
      fill_req_q    <= 1'b0;
      beat_cnt_q    <= '0;
      beat_vld_q    <= '0;
      beat_err_q    <= '0;
      write_q       <= 1'b0;
    end else begin
      fill_active_q <= fill_active_d;
      write_q       <= beat_last && !fill_dev_q;
      if (fill_load) begin
        fill_req_q <= fill_active_d;
        fill_kill_q <= 1'b0;
        fill_err_q <= 1'b0;
        beat_cnt_q <= '0;
        beat_vld_q <= '0;
        beat_err_q <= '0;
        fill_pre_q <= !f1_take_o && !pend_start;
        if (f1_take_o) begin
          fill_line_q  <= f1_line_i[31:5];
          fill_word_q  <= f1_line_i[4:3];
          fill_dev_q   <= f1_dev;
          fill_priv_q  <= f1_priv_m_i;
          fill_alloc_q <= port_victim[2];
          fill_lock_q  <= port_victim[1];
          fill_way_q   <= port_victim[0];
        end else if (pend_start) begin
          fill_line_q  <= f2_line_q[31:5];
          fill_word_q  <= f2_line_q[4:3];
          fill_dev_q   <= f2_dev_q;
          fill_priv_q  <= f2_priv_q;
          fill_alloc_q <= pend_victim[2] && !f2_dev_q;
          fill_lock_q  <= pend_victim[1];
          fill_way_q   <= pend_victim[0];
        end else begin
          fill_line_q  <= pl_line_q;
          fill_word_q  <= '0;
          fill_dev_q   <= 1'b0;
          fill_priv_q  <= 1'b1;
          fill_alloc_q <= 1'b1;
          fill_lock_q  <= 1'b1;
          fill_way_q   <= ctl_way;
        end
      end else begin
        if (biu_rsp_i.gnt) begin
          fill_req_q <= 1'b0;
        end
        if (fill_active_q && kill_now) begin
          fill_kill_q <= 1'b1;
        end
        if (biu_rsp_i.rvalid) begin
          beat_cnt_q           <= beat_cnt_q + 2'd1;
          beat_vld_q[beat_idx] <= 1'b1;
          beat_err_q[beat_idx] <= biu_rsp_i.err;
          fill_err_q           <= fill_err_q || biu_rsp_i.err;
        end
      end
    end
  end

  // Beat data (datapath: written with its beat, no reset).
  for (genvar k = 0; k < 4; k++) begin : gen_beat
    always_ff @(posedge clk_i) begin
      if (biu_rsp_i.rvalid && (beat_idx == 2'(k))) begin
        beat_q[k] <= biu_rsp_i.rdata;
      end
    end
  end

  always_comb begin
    biu_req_o        = '0;
    biu_req_o.req    = fill_req_q;
    biu_req_o.addr   = {fill_line_q, fill_dev_q ? fill_word_q : 2'b00};
    biu_req_o.len    = fill_dev_q ? 2'd0 : 2'd3;
    biu_req_o.device = fill_dev_q;
    biu_req_o.priv_m = fill_priv_q;
  end

  // ------------------------------------------------------------------------------------------
  // Registered LRU update and valid clears
  // ------------------------------------------------------------------------------------------
  always_comb begin
    clr_a_d = '0;
    clr_a_d.set = port_set;
    if (inva) begin
      // the line in the tags, or the line being written in this cycle
      clr_a_d.v    = 1'b1;
      clr_a_d.ways = port_match;
      if (write_q && write_ok && (fill_line_q == inva_line)) begin
        clr_a_d.ways[fill_way_q] = 1'b1;
      end
    end else if (pl_exec) begin
      // a tag parity error, or the preload line in the other way
      clr_a_d.v    = 1'b1;
      clr_a_d.ways = port_tperr | (port_match & ~(Ways'(1) << ctl_way));
    end else if (f1_take_o) begin
      clr_a_d.v    = 1'b1;
      clr_a_d.ways = port_tperr;
    end
  end

  always_comb begin
    clr_b_d      = '0;
    clr_b_d.set  = f2_line_q[SetHi:5];
    clr_b_d.ways = Ways'(1) << f2_way_q;
    // a data parity error on a hit; not when this cycle's line write replaces that line
    clr_b_d.v    = f2_perr_o && !(write_q && write_ok &&
                                  (fill_line_q[SetHi:5] == f2_line_q[SetHi:5]) &&
                                  (fill_way_q == f2_way_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lru_upd_q <= 1'b0;
      lru_set_q <= '0;
      lru_way_q <= 1'b0;
      clr_a_q   <= '0;
      clr_b_q   <= '0;
    end else begin
      lru_upd_q <= f1_take_o && port_hit && !port_fill;
      lru_set_q <= port_set;
      lru_way_q <= !port_hit_way;
      clr_a_q   <= clr_a_d;
      clr_b_q   <= clr_b_d;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Line state, per set
  // ------------------------------------------------------------------------------------------
  for (genvar s = 0; s < Sets; s++) begin : gen_set
    logic            wr_set;  // the line write of this cycle is in this set
    logic [Ways-1:0] wr_way;
    logic [Ways-1:0] clr_pend;
    logic [Ways-1:0] clr_now;
    tag_t            tag_q   [Ways];
    logic [Ways-1:0] valid_q;
    logic [Ways-1:0] valid_d;
    logic [Ways-1:0] lock_q;
    logic [Ways-1:0] lock_d;
    logic            lru_q;
    logic            lru_d;

    assign wr_set = write_q && write_ok && (fill_line_q[SetHi:5] == set_t'(s));
    assign wr_way = wr_set ? (Ways'(1) << fill_way_q) : '0;
    assign clr_now = (invall || fence_i_i) ? '1 :
                     ((invsw && (invsw_set == set_t'(s))) ? (Ways'(1) << invsw_way) : '0);
    assign clr_pend = ((clr_a_q.v && (clr_a_q.set == set_t'(s))) ? clr_a_q.ways : '0) |
                      ((clr_b_q.v && (clr_b_q.set == set_t'(s))) ? clr_b_q.ways : '0);

    // An invalidate of this cycle wins over the line write; the write wins over a pending
    // clear, which belongs to the line it replaces.
    assign valid_d = ((valid_q & ~clr_pend) | wr_way) & ~clr_now;
    assign lock_d  = unlockall ? '0 :
                     (lock_q | (fill_lock_q ? wr_way : '0) |
                      ((pl_lock_q && (pl_lock_set_q == set_t'(s))) ?
                       (Ways'(1) << ctl_way) : '0));
    always_comb begin
      lru_d = lru_q;
      if (wr_set) begin
        lru_d = !fill_way_q;
      end else if (lru_upd_q && (lru_set_q == set_t'(s))) begin
        lru_d = lru_way_q;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= '0;
        lock_q  <= '0;
        lru_q   <= 1'b0;
      end else begin
        valid_q <= valid_d;
        lock_q  <= lock_d;
        lru_q   <= lru_d;
      end
    end

    for (genvar w = 0; w < Ways; w++) begin : gen_way
      always_ff @(posedge clk_i) begin
        if (wr_way[w]) begin
          tag_q[w] <= {^fill_line_q[31:TagLo], fill_line_q[31:TagLo]};
        end
      end
      assign tags[s][w] = tag_q[w];
    end

    assign valids[s] = valid_q;
    assign locks[s]  = lock_q;
    assign lrus[s]   = lru_q;
  end

  // ------------------------------------------------------------------------------------------
  // Data RAMs: one row per line and way, read by the F1 lookup and the debug read
  // ------------------------------------------------------------------------------------------
  assign ram_addr  = write_q ? fill_line_q[SetHi:5] : (dbg_q ? dbg_set : f1_line_i[SetHi:5]);
  assign ram_wdata = {beat_q[3], beat_q[2], beat_q[1], beat_q[0]};
  for (genvar l = 0; l < Lanes; l++) begin : gen_lane_parity
    assign ram_wcheck[l] = ^ram_wdata[l*32+:32];
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_data
    assign ram_req[w] = f1_take_o || dbg_exec || (write_q && write_ok && (fill_way_q == w));

    od_ram_1p #(
      .Depth (Sets),
      .Width (LineW),
      .Lanes (Lanes),
      .CheckW(1)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ram_req[w]),
      .we_i     (write_q),
      .addr_i   (ram_addr),
      .lane_we_i('1),
      .wdata_i  (ram_wdata),
      .wcheck_i (ram_wcheck),
      .rdata_o  (ram_rdata[w]),
      .rcheck_o (ram_rcheck[w])
    );
  end

  // ------------------------------------------------------------------------------------------
  // F2
  // ------------------------------------------------------------------------------------------
  assign f2_beat_now = f2_valid_q && !f2_ram_q && !f2_wait_q && biu_rsp_i.rvalid &&
                       (beat_idx == f2_line_q[4:3]);

  always_comb begin
    f2_ready_d = f2_ready_q || f2_beat_now;
    if (f1_take_o) begin
      f2_ready_d = port_fill ? (beat_vld_q[f1_line_i[4:3]] ||
                                (biu_rsp_i.rvalid && (beat_idx == f1_line_i[4:3]))) :
                               (port_hit && !f1_dev);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_valid_q <= 1'b0;
      f2_line_q  <= '0;
      f2_ram_q   <= 1'b0;
      f2_way_q   <= 1'b0;
      f2_wait_q  <= 1'b0;
      f2_dev_q   <= 1'b0;
      f2_priv_q  <= 1'b0;
      f2_ready_q <= 1'b0;
    end else begin
      f2_ready_q <= f2_ready_d;
      if (f1_take_o) begin
        f2_valid_q <= 1'b1;
        f2_line_q  <= f1_line_i;
        f2_ram_q   <= port_hit && !port_fill && !f1_dev;
        f2_way_q   <= port_hit_way;
        f2_wait_q  <= !(port_hit && !f1_dev) && !port_fill && fill_active_q;
        f2_dev_q   <= f1_dev;
        f2_priv_q  <= f1_priv_m_i;
      end else begin
        if (flush_i || f2_consume_i) begin
          f2_valid_q <= 1'b0;
        end
        if (pend_start) begin
          f2_wait_q <= 1'b0;
        end
      end
    end
  end

  assign f2_ram_word  = ram_rdata[f2_way_q][f2_line_q[4:3]*FETCH_W+:FETCH_W];
  assign f2_ram_chk   = ram_rcheck[f2_way_q][f2_line_q[4:3]*2+:2];
  assign f2_ready_o   = f2_valid_q && f2_ready_q;
  assign f2_present_o = f2_valid_q && (f2_ready_q || f2_beat_now);
  assign f2_data_o    = f2_ram_q ? f2_ram_word :
                        (f2_ready_q ? beat_q[f2_line_q[4:3]] : biu_rsp_i.rdata);
  assign f2_err_o     = !f2_ram_q && (f2_ready_q ? beat_err_q[f2_line_q[4:3]] : biu_rsp_i.err);
  assign f2_perr_o    = f2_valid_q && f2_ram_q &&
                        ((^f2_ram_word[31:0] != f2_ram_chk[0]) ||
                         (^f2_ram_word[63:32] != f2_ram_chk[1]));

  // ------------------------------------------------------------------------------------------
  // Debug read: a reserved cycle for the tag flops and the data RAM; no state changes
  // ------------------------------------------------------------------------------------------
  assign dbg_exec = dbg_q && !inva && !pl_look_q && !write_q;
  assign dbg_done = (dbg_exec && dbg_tag) || dbg_rd_q;

  always_comb begin
    dbg_data = ram_rdata[dbg_way][dbg_word*32+:32];
    if (!dbg_rd_q) begin
      dbg_data = '0;
      dbg_data[31] = valids[dbg_set][dbg_way];
      dbg_data[30] = locks[dbg_set][dbg_way];
      dbg_data[29] = lrus[dbg_set];
      dbg_data[28] = port_tag_rd[dbg_way][TagW];
      dbg_data[TagW-1:0] = port_tag_rd[dbg_way][TagW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_pend_q <= 1'b0;
      dbg_q      <= 1'b0;
      dbg_rd_q   <= 1'b0;
    end else begin
      dbg_rd_q <= dbg_exec && !dbg_tag;
      dbg_q    <= dbg_pend_q && !dbg_q && !dbg_start;
      if (dbg_start) begin
        dbg_pend_q <= 1'b1;
      end else if (dbg_exec) begin
        dbg_pend_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Events
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_hit_q  <= 1'b0;
      ev_miss_q <= 1'b0;
      perr_q    <= 1'b0;
      pl_err_q  <= 1'b0;
    end else begin
      ev_hit_q  <= f1_take_o && !f1_dev && (port_hit || port_fill);
      ev_miss_q <= (f1_start && !f1_dev) || (pend_start && !f2_dev_q);
      perr_q    <= f2_perr_o || ((f1_take_o || pl_exec) && (|port_tperr));
      pl_err_q  <= write_q && fill_pre_q && fill_err_q;
    end
  end

  assign ev_hit_o    = ev_hit_q;
  assign ev_miss_o   = ev_miss_q;
  assign ev_refill_o = fill_active_q && !write_q && !fill_dev_q;

`ifdef OD_ASSERT_ON
  // No line is held in two ways, and a fill-buffer line is not in the tags.
  a_match_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_match));
  a_fill_not_tagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(port_fill && port_hit));
  // Beats come only for the fill buffer's burst, after its grant.
  a_beat_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!biu_rsp_i.rvalid || (fill_active_q && !write_q && !fill_req_q)));
  // A request is held until its grant.
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fill_req_q && !biu_rsp_i.gnt) |=> (fill_req_q && $stable(
      fill_line_q
  )));
  // The fetch unit holds F1 while F2 waits, and takes a presented word.
  a_f1_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(f1_want_i && f2_valid_q && !f2_ready_q && !flush_i)));
  a_f2_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (!(f2_present_o && !flush_i) || f2_consume_i));
  // One user of the lookup port besides F1.
  a_port_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({inva, pl_exec, dbg_exec}));
`endif

endmodule
