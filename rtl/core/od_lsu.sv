// od_lsu: load-store unit of slot 0 for the X and Y DTCMs, with the store buffer.
//
// E1: address (rs1 + imm, or the pointer address of od_agu), misalignment and range checks, store-buffer lookup, the DTCM read (address registered into the RAM at the end of
// E1) or the store-buffer allocation. Requests are decided from flops: a live load reads every
// DTCM port whose banks it claims (xclaim_o/yclaim_o: the banks of a pointer address, known at
// the start of E1, or every bank for a base + offset or indexed address) in each cycle E1
// advances, whatever its predicate, kill, late address or store-buffer hit (a TCM read has no
// side effect), and a committed store drains on a port the load does not read. A claimed bank
// is refused only in the slave's starvation slot, announced by the TCM's refusal flop one
// cycle ahead; then E1 stalls (e1_refused_o) before it reads, so a read is always granted and
// a dual X/Y load reads both halves in one cycle. A load whose bytes are partly in the store
// buffer replays from W (e1_replay_o). Accesses outside the DTCMs do nothing here and are
// performed at W by od_serial_access (e1_serial_o).
// E2: the TCM row returns (one cycle after the read), forwarded words are merged, the bytes at
// the address are shifted down (a load within one 64-bit DTCM row at any alignment: a funnel
// shift of its two words) and extended (e2_rdata_o); rvalid with err is a precise load access
// fault.
// W: w_commit_i marks the oldest uncommitted store committed; flush_i squashes the rest.
module od_lsu
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned Banks = Cfg.tcm_banks
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  // E1: operation of slot 0
  input  logic             e1_live_i,       // LSU instruction with no exception from D (flops)
  input  logic             e1_valid_i,      // ... and a true predicate
  input  logic             e1_stall_i,      // E1 does not advance this cycle (from flops)
  input  logic             e1_kill_i,       // the instruction is squashed this cycle
  input  logic             e1_store_i,
  input  od_mem_size_e     e1_size_i,
  input  logic             e1_unsigned_i,
  input  logic [31:0]      e1_base_i,       // rs1, forwarded
  input  logic [31:0]      e1_imm_i,
  input  logic             e1_ptr_i,        // pointer access: the address is e1_ptr_addr_i
  input  logic             e1_ptr_early_i,  // ... and it comes from flops ([p], pre, post)
  input  logic [31:0]      e1_ptr_addr_i,
  input  logic [31:0]      e1_ptr_early_addr_i, // the same for [p], pre, post: from flops
  input  logic             e1_dual_i,       // dual X/Y load: e1_ptr_addr_i is the X address
  input  logic [31:0]      e1_addr_y_i,     // Y address of a dual load (from flops)
  input  logic [31:0]      e1_store_data_i, // rs2, forwarded
  output logic             e1_refused_o,    // E1 stalls: a claimed bank is refused
  output logic             e1_exc_o,
  output od_exc_cause_e    e1_cause_o,
  output logic [31:0]      e1_addr_o,       // byte address of the (X) access
  output logic [31:0]      e1_tval_o,       // faulting address (mtval)
  output logic [3:0]       e1_be_o,         // bytes of the word accessed
  output logic [31:0]      e1_lane_data_o,  // store data in its byte lanes, other bytes zero
  output logic             e1_replay_o,     // load partly covered by the store buffer
  output logic             e1_serial_o,     // access outside the DTCMs, performed at W
  output logic             e1_periph_o,     // ... in the core-local peripheral region
  // E2: load result
  output logic [31:0]      e2_rdata_o,      // aligned and extended
  output logic [31:0]      e2_word_o,       // the 32-bit word after forwarding
  output logic             e2_err_o,
  output logic [31:0]      e2_word_y_o,     // Y word of a dual load
  // W: commit and flush
  input  logic             w_commit_i,
  input  logic             flush_i,
  input  logic             biu_wr_pending_i,
  // store-buffer status for issue
  output logic             sb_empty_o,
  output logic             sb_full_o,
  output logic             sb_almost_full_o,
  // X and Y DTCM ports, bank claims and registered refusals
  output tcm_req_t         xdtcm_req_o,
  input  tcm_rsp_t         xdtcm_rsp_i,
  output logic [Banks-1:0] xclaim_o,
  input  logic [Banks-1:0] xrefuse_i,
  output tcm_req_t         ydtcm_req_o,
  input  tcm_rsp_t         ydtcm_rsp_i,
  output logic [Banks-1:0] yclaim_o,
  input  logic [Banks-1:0] yrefuse_i,
  // PMP check of the Y address of a dual X/Y load (e1_addr_y_i, from flops); od_pmp checks
  // the other loads and stores on their registered E2 address
  input  logic             pmp_ld2_fault_i
);

  localparam int unsigned PeriphBytes = 64 * 1024;
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0;

  localparam logic TcmX = 1'b0;
  localparam logic TcmY = 1'b1;

  // ------------------------------------------------------------------------------------------
  // E1: address, byte enables, checks
  // ------------------------------------------------------------------------------------------
  logic [31:0] addr;
  logic [3:0]  be;
  logic [3:0]  be_hi;         // bytes of a misaligned load in the next word of its row
  logic        unaligned;     // the address is not a multiple of the size
  logic        in_row;        // ... and the bytes lie in one 64-bit row
  logic        misaligned;    // trapped: unaligned and not a load within one DTCM row
  logic        in_x;
  logic        in_y;
  logic        tcm_sel;
  logic        y_in_y;
  logic        y_misaligned;
  logic        in_p;
  logic        in_p_region;
  logic        in_a;

  assign addr = e1_ptr_i ? e1_ptr_addr_i : (e1_base_i + e1_imm_i);
  assign in_x = od_in_region(addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign in_y = od_in_region(addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign in_p_region = od_in_region(addr, Cfg.periph_base, PeriphBytes);
  assign in_p = in_p_region && !e1_dual_i && (e1_size_i == MEM_W);
  // Accesses on the data port at W: the ITCM (which od_top steers to the ITCM's core port)
  // and every address outside the TCM map (AXI); a dual load reaches the DTCMs only.
  assign in_a = !in_x && !in_y && !in_p_region && !e1_dual_i;
  assign tcm_sel = (in_y && !e1_dual_i) ? TcmY : TcmX;
  assign y_in_y = od_in_region(e1_addr_y_i, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign y_misaligned = (e1_addr_y_i[1:0] != 2'b00);

  // The byte enables of the word at addr[31:2] and, for a load that runs past it, of the next
  // word: the size's mask shifted by addr[1:0] over eight bytes.
  always_comb begin
    logic [7:0] mask;
    unique case (e1_size_i)
      MEM_B: begin
        mask = 8'b0000_0001;
        unaligned = 1'b0;
        in_row = 1'b1;
        e1_lane_data_o = {4{e1_store_data_i[7:0]}};
      end
      MEM_H: begin
        mask = 8'b0000_0011;
        unaligned = addr[0];
        in_row = (addr[2:0] != 3'd7);
        e1_lane_data_o = {2{e1_store_data_i[15:0]}};
      end
      default: begin
        mask = 8'b0000_1111;
        unaligned = (addr[1:0] != 2'b00);
        in_row = !addr[2] || (addr[1:0] == 2'b00);
        e1_lane_data_o = e1_store_data_i;
      end
    endcase
    {be_hi, be} = mask << addr[1:0];
    for (int unsigned b = 0; b < 4; b++) begin
      if (!be[b]) begin
        e1_lane_data_o[8*b+:8] = 8'h00;
      end
    end
  end

  // A load (not a dual load) whose bytes lie in one 64-bit row of the X or the Y DTCM is
  // performed whatever its alignment: the row is one TCM read of one bank, and E2 takes the
  // bytes at the address from it. Every other unaligned access traps. Misalignment is
  // reported before the access fault, as on the reference simulator.
  assign misaligned = unaligned && !(!e1_store_i && !e1_dual_i && (in_x || in_y) && in_row);

  always_comb begin
    e1_exc_o = 1'b0;
    e1_cause_o = EXC_LOAD_ACCESS;
    e1_tval_o = addr;
    if (misaligned) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = e1_store_i ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED;
    end else if (!in_x && (!in_y || e1_dual_i) && !in_p && !in_a) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = e1_store_i ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else if (e1_dual_i && y_misaligned) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = EXC_LOAD_MISALIGNED;
      e1_tval_o = e1_addr_y_i;
    end else if (e1_dual_i && (!y_in_y || pmp_ld2_fault_i)) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = EXC_LOAD_ACCESS;
      e1_tval_o = e1_addr_y_i;
    end
  end

  assign e1_addr_o = addr;
  assign e1_be_o = be;
  assign e1_serial_o = e1_valid_i && !e1_exc_o && (in_p || in_a);
  assign e1_periph_o = in_p;

  // ------------------------------------------------------------------------------------------
  // Bank claims, from flops: the live load of E1 and the drain at the head of the buffer.
  // ------------------------------------------------------------------------------------------
  logic             ld_live;
  logic             early_x_in_x;
  logic             early_x_in_y;
  logic [Banks-1:0] ld_claim_x;
  logic [Banks-1:0] ld_claim_y;
  logic [Banks-1:0] dr_claim_x;
  logic [Banks-1:0] dr_claim_y;
  logic             sb_drain_valid;
  logic             sb_drain_tcm;
  logic [29:0]      sb_drain_waddr;

  // Only the bank bits above the 64-bit word offset are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [Banks-1:0] bank_of(input logic [31:0] a);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Banks-1:0] onehot;
    onehot = '0;
    if (Banks > 1) begin
      onehot[a[3+:BankBits]] = 1'b1;
    end else begin
      onehot = '1;
    end
    return onehot;
  endfunction

  assign ld_live = e1_live_i && !e1_store_i;
  assign early_x_in_x = od_in_region(e1_ptr_early_addr_i, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign early_x_in_y = od_in_region(e1_ptr_early_addr_i, Cfg.ydtcm_base, Cfg.ydtcm_bytes);

  always_comb begin
    ld_claim_x = '0;
    ld_claim_y = '0;
    if (ld_live) begin
      if (!e1_ptr_early_i) begin
        ld_claim_x = '1;
        ld_claim_y = '1;
      end else if (e1_dual_i) begin
        ld_claim_x = bank_of(e1_ptr_early_addr_i);
        ld_claim_y = bank_of(e1_addr_y_i);
      end else begin
        ld_claim_x = early_x_in_x ? bank_of(e1_ptr_early_addr_i) : '0;
        ld_claim_y = early_x_in_y ? bank_of(e1_ptr_early_addr_i) : '0;
      end
    end
  end

  assign dr_claim_x = (sb_drain_valid && (sb_drain_tcm == TcmX)) ?
                      bank_of({sb_drain_waddr, 2'b00}) : '0;
  assign dr_claim_y = (sb_drain_valid && (sb_drain_tcm == TcmY)) ?
                      bank_of({sb_drain_waddr, 2'b00}) : '0;
  assign xclaim_o = ld_claim_x | dr_claim_x;
  assign yclaim_o = ld_claim_y | dr_claim_y;
  assign e1_refused_o = ((ld_claim_x & xrefuse_i) != '0) || ((ld_claim_y & yrefuse_i) != '0);

  // ------------------------------------------------------------------------------------------
  // Store buffer
  // ------------------------------------------------------------------------------------------
  logic        load_ok;
  logic        store_ok;
  logic        sb_alloc;
  logic [3:0]  sb_drain_be;
  logic [31:0] sb_drain_wdata;
  logic        sb_drain_ack;
  logic        sb_hit;
  logic        sb_partial;
  logic [31:0] sb_fwd_data;
  logic        sb_hit_y;
  logic        sb_partial_y;
  logic [31:0] sb_fwd_data_y;
  logic        sb_tcm_empty;

  assign load_ok = e1_valid_i && !e1_store_i && !e1_exc_o && !in_p && !in_a;
  // A store to a DTCM allocates whatever its exception (misaligned, PMP): a faulting store
  // never retires, so its entry is never committed and the flush of its trap drops it. The
  // allocation therefore waits for the region decode of the address only (od_pmp checks the
  // E2 address).
  assign store_ok = e1_valid_i && e1_store_i && (in_x || in_y);
  assign sb_alloc = store_ok && !e1_stall_i && !e1_kill_i;

  od_store_buffer #(
    .Cfg(Cfg)
  ) u_store_buffer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .alloc_i          (sb_alloc),
    .alloc_tcm_i      (tcm_sel),
    .alloc_waddr_i    (addr[31:2]),
    .alloc_be_i       (be),
    .alloc_wdata_i    (e1_lane_data_o),
    .commit_i         (w_commit_i),
    .squash_i         (flush_i),
    .drain_valid_o    (sb_drain_valid),
    .drain_tcm_o      (sb_drain_tcm),
    .drain_waddr_o    (sb_drain_waddr),
    .drain_be_o       (sb_drain_be),
    .drain_wdata_o    (sb_drain_wdata),
    .drain_ack_i      (sb_drain_ack),
    .lookup_tcm_i     (tcm_sel),
    .lookup_waddr_i   (addr[31:2]),
    .lookup_be_i      (be),
    .lookup_hit_o     (sb_hit),
    .lookup_partial_o (sb_partial),
    .lookup_wdata_o   (sb_fwd_data),
    .lookup2_tcm_i    (e1_dual_i ? TcmY : tcm_sel),
    .lookup2_waddr_i  (e1_dual_i ? e1_addr_y_i[31:2] : {addr[31:3], 1'b1}),
    .lookup2_be_i     (e1_dual_i ? 4'b1111 : be_hi),
    .lookup2_hit_o    (sb_hit_y),
    .lookup2_partial_o(sb_partial_y),
    .lookup2_wdata_o  (sb_fwd_data_y),
    .empty_o          (sb_tcm_empty),
    .full_o           (sb_full_o),
    .almost_full_o    (sb_almost_full_o)
  );

  assign sb_empty_o = sb_tcm_empty && !biu_wr_pending_i;
  // The Y access of a dual load uses the second lookup; so does the second word of a load that
  // runs past its word within the row (its bytes be_hi; none for another single load, which
  // then never hits or partly hits there). Each word is forwarded when the buffer covers all
  // of its bytes, read from the TCM when it covers none, and the load replays when it covers
  // some of either word.
  assign e1_replay_o = load_ok && (sb_partial || sb_partial_y);

  // ------------------------------------------------------------------------------------------
  // DTCM requests, decided from flops: a live load reads every DTCM port whose banks it
  // claims in each cycle E1 advances, whatever its late address, region, alignment or
  // store-buffer hit (a TCM read has no side effect; an address outside that TCM is answered
  // with an error the load ignores, and a store-buffer hit takes its bytes in E2). So the
  // address adder and the store-buffer lookup reach only the RAM address and E2 registers,
  // never a request, a drain or a grant. The read of E1 has priority over the drain on its
  // port; the drain goes when the E1 load does not read that port and never requests a
  // refused bank.
  // ------------------------------------------------------------------------------------------
  logic ld_go;
  logic read_go;
  logic read_x;
  logic read_y;
  logic drain_x;
  logic drain_y;

  assign ld_go = ld_live && !e1_stall_i;
  assign read_x = ld_go && (ld_claim_x != '0);
  assign read_y = ld_go && (ld_claim_y != '0);
  // the load's own TCM was read (late, E2 registers only)
  assign read_go = ld_go && (in_x || in_y);
  assign drain_x = ((dr_claim_x & ~xrefuse_i) != '0) && !read_x;
  assign drain_y = ((dr_claim_y & ~yrefuse_i) != '0) && !read_y;
  // A drain never requests a refused bank, and the TCM grants every other core request: the
  // drain completes in its request cycle without waiting for the grant (asserted below).
  assign sb_drain_ack = drain_x || drain_y;

  // The store buffer holds a 32-bit word; the TCM word is 64 bits with byte enables.
  function automatic tcm_req_t tcm_request(
      input logic read, input logic drain, input logic [29:0] read_waddr,
      input logic [29:0] drain_waddr, input logic [3:0] drain_be, input logic [31:0] drain_wdata);
    tcm_req_t req;
    req = '0;
    req.req = read || drain;
    req.we = !read && drain;
    req.addr = read ? {read_waddr, 2'b00} : {drain_waddr, 2'b00};
    req.wdata = {2{drain_wdata}};
    if (read) begin
      req.be = '1;
    end else begin
      req.be = drain_waddr[0] ? {drain_be, 4'b0000} : {4'b0000, drain_be};
    end
    return req;
  endfunction

  assign xdtcm_req_o = tcm_request(read_x, drain_x, addr[31:2], sb_drain_waddr, sb_drain_be,
                                   sb_drain_wdata);
  assign ydtcm_req_o = tcm_request(read_y, drain_y, e1_dual_i ? e1_addr_y_i[31:2] : addr[31:2],
                                   sb_drain_waddr, sb_drain_be, sb_drain_wdata);

  // ------------------------------------------------------------------------------------------
  // E2 registers: what the load in E2 needs to pick and align its data
  // ------------------------------------------------------------------------------------------
  logic         e2_read_q;    // the (X) access read a DTCM
  logic         e2_read_y_q;  // the Y access of a dual load read the Y DTCM
  logic         e2_tcm_q;
  logic [2:0]   e2_offset_q;
  od_mem_size_e e2_size_q;
  logic         e2_unsigned_q;
  logic         e2_fwd_q;
  logic [31:0]  e2_fwd_data_q;
  logic         e2_offset_y_q;
  logic         e2_fwd_y_q;       // the second lookup forwards: Y word, or the next word
  logic [31:0]  e2_fwd_data_y_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_read_q <= 1'b0;
      e2_read_y_q <= 1'b0;
    end else begin
      e2_read_q <= read_go;
      e2_read_y_q <= ld_go && e1_dual_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      e2_tcm_q <= tcm_sel;
      e2_offset_q <= addr[2:0];
      e2_size_q <= e1_size_i;
      e2_unsigned_q <= e1_unsigned_i;
      e2_fwd_q <= sb_hit;
      e2_fwd_data_q <= sb_fwd_data;
      e2_offset_y_q <= e1_addr_y_i[2];
      e2_fwd_y_q <= sb_hit_y;
      e2_fwd_data_y_q <= sb_fwd_data_y;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: data return, merge, alignment, extension
  // ------------------------------------------------------------------------------------------
  logic [63:0] rdata64;
  logic        rvalid;
  logic        rerr;
  logic [31:0] word;
  logic [31:0] word_hi;  // the next word of the row, for a load that runs past its word
  logic [31:0] shifted;

  assign rdata64 = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.rdata : xdtcm_rsp_i.rdata;
  assign rvalid = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.rvalid : xdtcm_rsp_i.rvalid;
  assign rerr = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.err : xdtcm_rsp_i.err;

  assign word = e2_fwd_q ? e2_fwd_data_q : (e2_offset_q[2] ? rdata64[63:32] : rdata64[31:0]);
  // A load that runs past its word started in the lower word of the row (in_row in E1), so the
  // next word is the upper one: the alignment is a funnel shift of the two, by bytes.
  assign word_hi = e2_fwd_y_q ? e2_fwd_data_y_q : rdata64[63:32];
  assign shifted = 32'({word_hi, word} >> {e2_offset_q[1:0], 3'b000});
  assign e2_word_o = word;
  assign e2_err_o = (e2_read_q && rvalid && rerr) ||
                    (e2_read_y_q && ydtcm_rsp_i.rvalid && ydtcm_rsp_i.err);
  assign e2_word_y_o = e2_fwd_y_q ? e2_fwd_data_y_q :
                       (e2_offset_y_q ? ydtcm_rsp_i.rdata[63:32] : ydtcm_rsp_i.rdata[31:0]);

  always_comb begin
    unique case (e2_size_q)
      MEM_B: e2_rdata_o = {{24{shifted[7] && !e2_unsigned_q}}, shifted[7:0]};
      MEM_H: e2_rdata_o = {{16{shifted[15] && !e2_unsigned_q}}, shifted[15:0]};
      default: e2_rdata_o = shifted;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // A read returns its data in the next cycle.
  a_read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_read_q || rvalid));
  a_read_y_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_read_y_q || ydtcm_rsp_i.rvalid));
  // A read is always granted: its bank is claimed and not refused (E1 stalls otherwise).
  a_read_x_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!read_x || xdtcm_rsp_i.gnt));
  a_read_y_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!read_y || ydtcm_rsp_i.gnt));
  a_drain_x_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!drain_x || xdtcm_rsp_i.gnt));
  a_drain_y_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!drain_y || ydtcm_rsp_i.gnt));
  // Every bank the core requests is claimed.
  a_claim_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!xdtcm_req_o.req || !in_x_req(
      xdtcm_req_o.addr
  ) || ((bank_of(
      xdtcm_req_o.addr
  ) & ~xclaim_o) == '0)));
  a_claim_y :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!ydtcm_req_o.req || !in_y_req(
      ydtcm_req_o.addr
  ) || ((bank_of(
      ydtcm_req_o.addr
  ) & ~yclaim_o) == '0)));
  // A dual load's two accesses are in the X and the Y DTCM respectively.
  a_dual_regions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && e1_dual_i) || (in_x && y_in_y)));
  // A read and a drain never share one port in a cycle.
  a_port_x_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(read_x && drain_x)));
  a_port_y_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(read_y && drain_y)));
  // Drains never reach an address outside the DTCMs, so a write never returns an error.
  a_no_alloc_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!sb_alloc || in_x || in_y));
  // A load performed past its word starts in the lower word of its row.
  a_unaligned_in_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && (be_hi != '0)) || (!addr[2] && !e1_dual_i && in_row)));
  // A replaying load allocates nothing and is a load.
  a_replay_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e1_replay_o || !e1_store_i));

  function automatic logic in_x_req(input logic [31:0] a);
    return od_in_region(a, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  endfunction
  function automatic logic in_y_req(input logic [31:0] a);
    return od_in_region(a, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  endfunction
`endif

endmodule
