// od_trace_pkt_stage: packet stage of the trace encoder.
//
// Holds the youngest classified instruction (pending) until its successor is classified, then
// decides its packet with the rules of the trace page ("Packets": block start, block end, end
// of qualification), keeping the branch map, the previous instruction's discontinuity and
// privilege and the reported-exception flag. Up to two instructions are decided a cycle
// (pending with rec_i[0] as successor, rec_i[0] with rec_i[1]), each giving at most one
// descriptor. The descriptors go into a FIFO of TR_DESC_DEPTH entries with two write ports;
// when a cycle's descriptors exceed the free entries (registered: desc_free_o), all of them
// are dropped, lost_o pulses and the stage drops instructions until one marked lost_rsm.
// flush_i decides the pending instruction as the last qualified one (trace disabled).
// qual_open_o: the pending instruction is qualified, so its packet (and, at the end of
// qualification, its support packet) is still to come. Latency: decided in the cycle the
// successor arrives, written at the clock edge; the FIFO's output is registered. Handshake:
// desc_valid_o/desc_ready_i.
module od_trace_pkt_stage
  import od_pkg::*;
  import od_trace_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  // classified instructions, rec_i[0] the older
  input  od_trace_rec_t  rec_i       [NUM_SLOTS],
  input  logic           flush_i,
  input  logic           ts_en_i,
  // sync period: a start packet after this many packets (0: none)
  input  logic [15:0]    sync_period_i,
  input  logic           sync_ack_i,
  output logic           sync_req_o,
  // a qualified instruction waits for its successor (its packet not yet decided)
  output logic           qual_open_o,
  // overflow: descriptors dropped this cycle
  output logic           lost_o,
  output logic [3:0]     desc_free_o,
  // descriptors to the packer
  output logic           desc_valid_o,
  input  logic           desc_ready_i,
  output od_trace_desc_t desc_o
);

  localparam int unsigned PtrW = $clog2(TR_DESC_DEPTH);

  if (TR_DESC_DEPTH < 4 || (TR_DESC_DEPTH & (TR_DESC_DEPTH - 1)) != 0) begin : gen_depth_check
    $fatal(1, "od_trace_pkt_stage: TR_DESC_DEPTH must be a power of two of at least 4");
  end

  // ------------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------------
  od_trace_rec_t pend_q;
  od_trace_rec_t pend_d;
  logic          pend_valid_q;
  logic          pend_valid_d;
  logic [4:0]    bcnt_q;         // pending branch-map bits
  logic [30:0]   bmap_q;
  logic          prv_upd_q;      // previous traced instruction an uninferable discontinuity
  logic [1:0]    prv_priv_q;
  logic          rep_exc_q;      // a trap packet without handler address was sent
  logic          lost2_q;        // lost state of this stage
  logic [15:0]   pkt_cnt_q;      // packets since the last start or trap packet
  logic          sync_req_q;

  // ------------------------------------------------------------------------------------------
  // Decision of one instruction f with successor n (nv: a successor exists)
  // ------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]  bcnt;
    logic [30:0] bmap;
    logic        prv_upd;
    logic [1:0]  prv_priv;
    logic        rep_exc;
    logic        lost;
  } st_t;

  // a decision reads only some fields of the successor
  /* verilator lint_off UNUSEDSIGNAL */
  typedef struct packed {
    st_t            st;
    logic           emit;
    od_trace_desc_t d;
  } dec_t;

  function automatic dec_t decide(input od_trace_rec_t f, input logic nv, input od_trace_rec_t n,
                                  input logic ts_en, input st_t st_in);
    st_t            st;
    logic           emit;
    od_trace_desc_t d;
    logic        n_exc;
    logic        n_cont;
    logic        end_q;
    logic [4:0]  cnt;
    logic [30:0] map;
    logic        start_pkt;
    logic        bs_emit;
    st = st_in;
    emit = 1'b0;
    d = '0;
    d.addr = f.pc;
    d.priv = f.priv;
    d.ts_en = ts_en;
    d.tstamp = f.tstamp;
    d.sbranch = 1'b1;
    if (f.lost_rsm) st.lost = 1'b0;
    if (!f.qual || f.drop || st.lost) return '{st: st, emit: 1'b0, d: d};
    n_exc = nv && (n.trap || n.intr);
    n_cont = nv && n.qual && !n.begin_tr;
    end_q = f.mismatch || !n_cont;
    // the instruction's own branch-map bit (0: taken)
    cnt = st.bcnt;
    map = st.bmap;
    if (f.branch) begin
      map[cnt] = !f.taken;
      cnt = cnt + 5'd1;
    end
    start_pkt = 1'b0;
    // block start
    if (f.begin_tr) begin
      emit = 1'b1;
      d.kind = PK_START;
      d.pre_sup = !f.learn;
      d.pre_qs = f.lost_rsm ? QS_TRACE_LOST : QS_NO_CHANGE;
      start_pkt = 1'b1;
    end else if (f.intr) begin
      emit = 1'b1;
      start_pkt = 1'b1;
      if (f.trap || !st.rep_exc) begin
        d.kind = PK_TRAP;
        d.thaddr = !f.trap;
        d.irq = f.irq;
        d.ecause = f.ecause;
      end else begin
        d.kind = PK_START;
      end
    end else if (f.resync || (f.priv != st.prv_priv)) begin
      emit = 1'b1;
      d.kind = PK_START;
      start_pkt = 1'b1;
    end else if (st.prv_upd) begin
      emit = 1'b1;
      if (f.trap) begin
        d.kind = PK_TRAP;
        start_pkt = 1'b1;
      end else begin
        d.kind = PK_ADDR;
        d.updiscon = n_exc || (nv && (n.resync || (n.priv != f.priv)));
      end
    end
    st.rep_exc = emit && (d.kind == PK_TRAP) && !d.thaddr && !f.intr;
    bs_emit = emit;
    // block end
    if (!emit && !f.trap) begin
      if (end_q || n_exc || (nv && (n.resync || (n.priv != f.priv)) && (cnt != 5'd0))) begin
        emit = 1'b1;
        d.kind = PK_ADDR;
      end else if (cnt == 5'd31) begin
        emit = 1'b1;
        d.kind = PK_BMAP_FULL;
      end
    end
    // end of qualification after this instruction
    if (end_q && emit) begin
      d.post_sup = 1'b1;
      d.post_qs = bs_emit ? QS_ENDED_NTR : QS_ENDED_REP;
    end
    // a format 3 packet carries the instruction's own branch in its branch field
    if (start_pkt && f.branch) begin
      d.sbranch = !f.taken;
    end
    d.nbr = (d.kind == PK_ADDR) ? cnt : 5'd31;
    d.bmap = map;
    if (emit) begin
      st.bcnt = 5'd0;
      st.bmap = '0;
    end else begin
      st.bcnt = cnt;
      st.bmap = map;
    end
    st.prv_upd = f.updiscon;
    st.prv_priv = f.priv;
    return '{st: st, emit: emit, d: d};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  st_t            st0;
  st_t            st1;
  st_t            st2;
  logic           emit0;
  logic           emit1;
  od_trace_desc_t desc0;
  od_trace_desc_t desc1;
  logic           dec0;           // pending decided this cycle
  logic           dec1;           // rec_i[0] decided this cycle
  logic [1:0]     n_want;
  logic           drop_cycle;
  logic [1:0]     n_wr;
  od_trace_desc_t wr_desc[2];
  logic           start_wr;       // a start or trap packet written: sync counter restarts

  always_comb begin : decide_pair
    od_trace_rec_t none;
    dec_t          r0;
    dec_t          r1;
    none = '0;
    r0 = '0;
    r1 = '0;
    st0 = '{bcnt: bcnt_q, bmap: bmap_q, prv_upd: prv_upd_q, prv_priv: prv_priv_q,
            rep_exc: rep_exc_q, lost: lost2_q};
    st1 = st0;
    st2 = st0;
    emit0 = 1'b0;
    emit1 = 1'b0;
    desc0 = '0;
    desc1 = '0;
    dec0 = pend_valid_q && (rec_i[0].valid || flush_i);
    dec1 = rec_i[0].valid && rec_i[1].valid;
    if (dec0) begin
      r0 = decide(pend_q, rec_i[0].valid, rec_i[0].valid ? rec_i[0] : none, ts_en_i, st0);
      st1 = r0.st;
      emit0 = r0.emit;
      desc0 = r0.d;
    end
    st2 = st1;
    if (dec1) begin
      r1 = decide(rec_i[0], 1'b1, rec_i[1], ts_en_i, st1);
      st2 = r1.st;
      emit1 = r1.emit;
      desc1 = r1.d;
    end
  end

  // descriptors wanted and written, older first
  always_comb begin : write_select
    n_want = 2'(emit0) + 2'(emit1);
    drop_cycle = ({2'b0, n_want} > desc_free_o);
    n_wr = drop_cycle ? 2'd0 : n_want;
    wr_desc[0] = emit0 ? desc0 : desc1;
    wr_desc[1] = desc1;
    start_wr = !drop_cycle && ((emit0 && (desc0.kind inside {PK_START, PK_TRAP})) ||
                               (emit1 && (desc1.kind inside {PK_START, PK_TRAP})));
  end

  // next pending instruction
  always_comb begin : pend_next
    pend_d = pend_q;
    pend_valid_d = pend_valid_q;
    if (rec_i[1].valid) begin
      pend_d = rec_i[1];
      pend_valid_d = 1'b1;
    end else if (rec_i[0].valid) begin
      pend_d = rec_i[0];
      pend_valid_d = 1'b1;
    end else if (dec0) begin
      pend_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      bcnt_q <= '0;
      bmap_q <= '0;
      prv_upd_q <= 1'b0;
      prv_priv_q <= 2'b11;
      rep_exc_q <= 1'b0;
      lost2_q <= 1'b0;
      pkt_cnt_q <= '0;
      sync_req_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_valid_d;
      if (drop_cycle) begin
        bcnt_q <= '0;
        bmap_q <= '0;
        lost2_q <= 1'b1;
        rep_exc_q <= 1'b0;
      end else begin
        bcnt_q <= st2.bcnt;
        bmap_q <= st2.bmap;
        lost2_q <= st2.lost;
        rep_exc_q <= st2.rep_exc;
      end
      prv_upd_q <= st2.prv_upd;
      prv_priv_q <= st2.prv_priv;
      if (start_wr) begin
        pkt_cnt_q <= '0;
      end else if (n_wr != 2'd0 && pkt_cnt_q != 16'hFFFF) begin
        pkt_cnt_q <= pkt_cnt_q + 16'(n_wr);
      end
      if (sync_ack_i) begin
        sync_req_q <= 1'b0;
      end else if ((sync_period_i != '0) && (pkt_cnt_q >= sync_period_i)) begin
        sync_req_q <= 1'b1;
      end
    end
  end

  // datapath: the pending instruction, loaded with every classified one
  always_ff @(posedge clk_i) begin
    if (rec_i[0].valid) begin
      pend_q <= pend_d;
    end
  end

  assign sync_req_o = sync_req_q;
  assign lost_o = drop_cycle;
  // The descriptor of the pending instruction is written into the FIFO at the clock edge at
  // which the pending register takes its successor, so qual_open_o falls in the cycle in
  // which that descriptor is in the FIFO (unless the cycle's descriptors were dropped): the
  // packer's drain condition (neither) never comes before the last packet.
  assign qual_open_o = pend_valid_q && pend_q.qual;

  // ------------------------------------------------------------------------------------------
  // Descriptor FIFO: two writes, one read a cycle
  // ------------------------------------------------------------------------------------------
  od_trace_desc_t      fifo_q [TR_DESC_DEPTH];
  logic [PtrW-1:0]     wptr_q;
  logic [PtrW-1:0]     rptr_q;
  logic [PtrW:0]       used_q;
  logic                rd;

  assign rd = desc_valid_o && desc_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      used_q <= '0;
      desc_free_o <= 4'(TR_DESC_DEPTH);
    end else begin
      wptr_q <= wptr_q + PtrW'(n_wr);
      rptr_q <= rptr_q + PtrW'(rd);
      used_q <= used_q + (PtrW + 1)'(n_wr) - (PtrW + 1)'(rd);
      desc_free_o <= 4'(TR_DESC_DEPTH) - 4'(used_q + (PtrW + 1)'(n_wr) - (PtrW + 1)'(rd));
    end
  end

  always_ff @(posedge clk_i) begin
    if (n_wr != 2'd0) fifo_q[wptr_q] <= wr_desc[0];
    if (n_wr == 2'd2) fifo_q[wptr_q+PtrW'(1)] <= wr_desc[1];
  end

  assign desc_valid_o = (used_q != '0);
  assign desc_o = fifo_q[rptr_q];

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // writes never exceed the free entries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((PtrW + 1)'(n_wr) <= (PtrW + 1)'(TR_DESC_DEPTH) - used_q));
  // the registered free count agrees with the occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(desc_free_o) == TR_DESC_DEPTH - 32'(used_q)));
  // a full branch map is sent at the instruction that fills it
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bcnt_q <= 5'd30));
  // the older record is valid whenever the younger one is
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rec_i[1].valid || rec_i[0].valid));
`endif

endmodule
