// od_lsu: load-store unit of slot 0 for the X and Y DTCMs, with the store buffer.
// E1: address (rs1 + imm, or od_agu's pointer address) and, beside it, the next 8-byte row's
// address; misalignment and range checks; store-buffer lookup of every word the access
// touches; the DTCM reads (address registered into the RAM at the end of E1) or the
// store-buffer allocation. Requests are decided from flops: a live load reads every DTCM
// whose banks it claims (xclaim_o/yclaim_o: the banks of a pointer address known at the start
// of E1, both banks of its DTCM for one that runs into the next row, every bank for a
// base + offset or indexed address) on the core port, and the next row on the DTCM's second
// read port when it claims both banks, in each cycle E1 advances, whatever its predicate,
// kill, late address or store-buffer hit (a TCM read has no side effect); a committed store
// drains on a port the load does not read. A claimed bank is refused only in the slave's
// starvation slot, announced by the TCM's refusal flop one cycle ahead; then E1 stalls
// (e1_refused_o) before it reads, so every read is granted in the cycle it is made. No load
// replays: the lookup's per-byte cover is registered into E2. Accesses outside the DTCMs are
// issued by od_ext_access (e1_serial_o, with the region and attribute for E2).
// E2: the rows return (one cycle after the read); each byte of each word is taken from the
// store buffer where an older entry writes it, else from its row (a 2:1 select per byte on
// flops); a funnel shift of the two words gives e2_rdata_o; rvalid with err is a precise
// load access fault; the E2 addresses of the second words and the Y half go to od_pmp.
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
  input  logic [28:0]      e1_ptr_next_row_i, // e1_ptr_addr_i[31:3] + 1 (od_agu, beside it)
  input  logic [28:0]      e1_y_next_row_i, // e1_addr_y_i[31:3] + 1 (od_agu, from flops)
  input  logic [31:0]      e1_store_data_i, // rs2, forwarded
  output logic             e1_refused_o,    // E1 stalls: a claimed bank is refused
  output logic             e1_exc_o,
  output od_exc_cause_e    e1_cause_o,
  output logic [31:0]      e1_addr_o,       // byte address of the (X) access
  output logic [31:0]      e1_tval_o,       // faulting address (mtval)
  output logic [3:0]       e1_be_o,         // bytes of the word accessed
  output logic [31:0]      e1_lane_data_o,  // store data in its byte lanes, other bytes zero
  output logic             e1_serial_o,     // access outside the DTCMs (external access)
  output logic             e1_periph_o,     // ... in the core-local peripheral region
  output logic             e1_itcm_o,       // ... in the ITCM (else the AXI master port)
  output logic             e1_device_o,     // ... with the device attribute
  // E2: load result
  output logic [31:0]      e2_rdata_o,      // aligned and extended
  output logic [31:0]      e2_word_o,       // the 32-bit word after forwarding
  output logic             e2_err_o,
  output logic [31:0]      e2_word_y_o,     // Y word of a dual load, aligned
  output logic [3:0]       e2_rmask_hi_o,   // bytes read of the next word (0: none)
  output logic [31:0]      e2_word_hi_o,    // the next word after forwarding
  // E2 addresses for the PMP check of every granule (registered)
  output logic [29:0]      e2_waddr_hi_o,   // word after the (X) access's word
  output logic             e2_dual_o,       // a dual load's Y half is in E2
  output logic [31:0]      e2_addr_y_o,     // ... its address
  output logic [29:0]      e2_waddr_y_hi_o, // ... and the word after its word
  // W: commit and flush
  input  logic             w_commit_i,
  input  logic             flush_i,
  input  logic             biu_wr_pending_i,
  // store-buffer status for issue
  output logic             sb_empty_o,
  output logic             sb_full_o,
  output logic             sb_almost_full_o,
  // X and Y DTCM ports, bank claims and registered refusals
  // (each DTCM: core port, second read port for the next row, claims, refusals)
  output tcm_req_t         xdtcm_req_o,
  input  tcm_rsp_t         xdtcm_rsp_i,
  output tcm_req_t         xdtcm_next_req_o,
  input  tcm_rsp_t         xdtcm_next_rsp_i,
  output logic [Banks-1:0] xclaim_o,
  input  logic [Banks-1:0] xrefuse_i,
  output tcm_req_t         ydtcm_req_o,
  input  tcm_rsp_t         ydtcm_rsp_i,
  output tcm_req_t         ydtcm_next_req_o,
  input  tcm_rsp_t         ydtcm_next_rsp_i,
  output logic [Banks-1:0] yclaim_o,
  input  logic [Banks-1:0] yrefuse_i
);

  localparam int unsigned PeriphBytes = 64 * 1024;
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0;

  localparam logic TcmX = 1'b0;
  localparam logic TcmY = 1'b1;

  localparam int unsigned Lookups = 4;  // store-buffer lookup ports, one per word
  localparam int unsigned LkFirst = 0;  // first word of the (X) access
  localparam int unsigned LkSecond = 1;  // the word after it
  localparam int unsigned LkYFirst = 2;  // first word of the Y half of a dual load
  localparam int unsigned LkYSecond = 3;  // the word after it

  // The bytes after a row of a DTCM of the given size lie in it unless the row is its last
  // one (an equality with a constant on the address bits below the size, no carry chain).
  function automatic logic last_row(input logic [31:0] a, input int unsigned bytes);
    return ((a & (bytes - 1)) | (od_core_pkg::TCM_ROW_BYTES - 1)) == (bytes - 1);
  endfunction

  // An access of the size at the row offset runs into the next row.
  function automatic logic crosses_row(input logic [2:0] offset, input od_mem_size_e size);
    unique case (size)
      MEM_B: return 1'b0;
      MEM_H: return offset == 3'd7;
      default: return offset[2] && (offset[1:0] != 2'b00);
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // E1: address, byte enables, checks
  // ------------------------------------------------------------------------------------------
  logic [31:0] addr;
  logic [28:0] row_next;      // addr[31:3] + 1: the next row, formed beside addr
  logic [29:0] waddr_hi;      // the word after addr's word
  logic [3:0]  be;
  logic [3:0]  be_hi;         // bytes of a misaligned load in the next word
  logic        unaligned;     // the address is not a multiple of the size
  logic        row_cross;         // ... and the bytes run into the next row
  logic        whole_x;       // every byte of the access is in the X DTCM
  logic        whole_y;       // ... in the Y DTCM
  logic        misaligned;    // trapped: unaligned and not a load wholly inside one DTCM
  logic        in_x;
  logic        in_y;
  logic        tcm_sel;
  logic        y_in_y;
  logic        y_cross;
  logic        y_misaligned;
  logic [29:0] y_waddr_hi;
  logic [3:0]  be_y;
  logic [3:0]  be_y_hi;
  logic        in_p;
  logic        in_p_region;
  logic        in_a;

  assign addr = e1_ptr_i ? e1_ptr_addr_i : (e1_base_i + e1_imm_i);
  assign row_next = e1_ptr_i ? e1_ptr_next_row_i :
                    od_core_pkg::od_row_after_sum(e1_base_i, e1_imm_i);
  // The word after addr's word is in addr's row or is the first word of the next row: a
  // select, no adder.
  assign waddr_hi = addr[2] ? {row_next, 1'b0} : {addr[31:3], 1'b1};
  assign in_x = od_in_region(addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign in_y = od_in_region(addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign in_p_region = od_in_region(addr, Cfg.periph_base, PeriphBytes);
  assign in_p = in_p_region && !e1_dual_i && (e1_size_i == MEM_W);
  // Accesses on the data port at W: the ITCM (which od_top steers to the ITCM's core port)
  // and every address outside the TCM map (AXI); a dual load reaches the DTCMs only.
  assign in_a = !in_x && !in_y && !in_p_region && !e1_dual_i;
  assign tcm_sel = (in_y && !e1_dual_i) ? TcmY : TcmX;
  assign row_cross = crosses_row(addr[2:0], e1_size_i);
  assign whole_x = in_x && !(row_cross && last_row(addr, Cfg.xdtcm_bytes));
  assign whole_y = in_y && !(row_cross && last_row(addr, Cfg.ydtcm_bytes));

  // The Y half of a dual load: a word through a pointer (flops).
  assign y_in_y = od_in_region(e1_addr_y_i, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign y_cross = crosses_row(e1_addr_y_i[2:0], MEM_W);
  assign y_misaligned = (e1_addr_y_i[1:0] != 2'b00) &&
                        !(y_in_y && !(y_cross && last_row(e1_addr_y_i, Cfg.ydtcm_bytes)));
  assign y_waddr_hi = e1_addr_y_i[2] ? {e1_y_next_row_i, 1'b0} : {e1_addr_y_i[31:3], 1'b1};
  assign {be_y_hi, be_y} = 8'b0000_1111 << e1_addr_y_i[1:0];

  // The byte enables of the word at addr[31:2] and, for a load that runs past it, of the next
  // word: the size's mask shifted by addr[1:0] over eight bytes.
  always_comb begin
    logic [7:0] mask;
    unique case (e1_size_i)
      MEM_B: begin
        mask = 8'b0000_0001;
        unaligned = 1'b0;
        e1_lane_data_o = {4{e1_store_data_i[7:0]}};
      end
      MEM_H: begin
        mask = 8'b0000_0011;
        unaligned = addr[0];
        e1_lane_data_o = {2{e1_store_data_i[15:0]}};
      end
      default: begin
        mask = 8'b0000_1111;
        unaligned = (addr[1:0] != 2'b00);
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

  // A load whose bytes all lie in one DTCM (a dual load's X half: in the X DTCM) is performed
  // at any alignment: its row and, when it runs into it, the next row (the other bank) are
  // read in one cycle, and E2 takes the bytes at the address from them. Every other unaligned
  // access traps. Misalignment is reported before the access fault, as on the reference
  // simulator; the X half of a dual load before its Y half.
  assign misaligned = unaligned && (e1_store_i || (e1_dual_i ? !whole_x : !(whole_x || whole_y)));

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
    end else if (e1_dual_i && !y_in_y) begin
      e1_exc_o = e1_valid_i;
      e1_cause_o = EXC_LOAD_ACCESS;
      e1_tval_o = e1_addr_y_i;
    end
  end

  assign e1_addr_o = addr;
  assign e1_be_o = be;
  assign e1_serial_o = e1_valid_i && !e1_exc_o && (in_p || in_a);
  assign e1_periph_o = in_p;
  // The region and the memory attribute go into E2 with the instruction, so that every
  // decision on an external access is taken from E2 and W flops.
  assign e1_itcm_o = in_a && od_in_region(addr, Cfg.itcm_base, Cfg.itcm_bytes);
  assign e1_device_o = in_p || (in_a && !e1_itcm_o && od_axi_device(addr[31:29]));

  // ------------------------------------------------------------------------------------------
  // Bank claims, from flops: the live load of E1 and the drain at the head of the buffer.
  // ------------------------------------------------------------------------------------------
  logic             ld_live;
  logic             early_x_in_x;
  logic             early_x_in_y;
  logic             early_cross;   // the pointer address (flops) runs into the next row
  logic [Banks-1:0] ld_claim_x;
  logic [Banks-1:0] ld_claim_y;
  logic             ld_next_x;     // the load reads the next row of the X DTCM
  logic             ld_next_y;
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
    onehot[a[3+:BankBits]] = 1'b1;
    return onehot;
  endfunction

  // The banks of a row and of the row after it (the next bank, cyclically).
  function automatic logic [Banks-1:0] banks_of(input logic [31:0] a, input logic both);
    logic [Banks-1:0] onehot;
    onehot = bank_of(a);
    return both ? (onehot | {onehot[Banks-2:0], onehot[Banks-1]}) : onehot;
  endfunction

  assign ld_live = e1_live_i && !e1_store_i;
  assign early_x_in_x = od_in_region(e1_ptr_early_addr_i, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign early_x_in_y = od_in_region(e1_ptr_early_addr_i, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign early_cross = crosses_row(e1_ptr_early_addr_i[2:0], e1_dual_i ? MEM_W : e1_size_i);

  // A base + offset or indexed load (late address) claims every bank of both DTCMs and reads
  // the next row on both unless it is a byte load; a pointer load claims its row's bank and,
  // when its address (flops) runs into the next row, that row's bank too, and reads it.
  always_comb begin
    ld_claim_x = '0;
    ld_claim_y = '0;
    ld_next_x = 1'b0;
    ld_next_y = 1'b0;
    if (ld_live) begin
      if (!e1_ptr_early_i) begin
        ld_claim_x = '1;
        ld_claim_y = '1;
        ld_next_x = (e1_size_i != MEM_B);
        ld_next_y = (e1_size_i != MEM_B);
      end else if (e1_dual_i) begin
        ld_claim_x = banks_of(e1_ptr_early_addr_i, early_cross);
        ld_claim_y = banks_of(e1_addr_y_i, y_cross);
        ld_next_x = early_cross;
        ld_next_y = y_cross;
      end else begin
        ld_claim_x = early_x_in_x ? banks_of(e1_ptr_early_addr_i, early_cross) : '0;
        ld_claim_y = early_x_in_y ? banks_of(e1_ptr_early_addr_i, early_cross) : '0;
        ld_next_x = early_x_in_x && early_cross;
        ld_next_y = early_x_in_y && early_cross;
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
  logic        lk_tcm     [Lookups];
  logic [29:0] lk_waddr   [Lookups];
  logic [3:0]  lk_be      [Lookups];
  logic [3:0]  lk_cover   [Lookups];
  logic [31:0] lk_wdata   [Lookups];
  logic        sb_tcm_empty;

  assign load_ok = e1_valid_i && !e1_store_i && !e1_exc_o && !in_p && !in_a;
  // A store to a DTCM allocates whatever its exception (misaligned, PMP): a faulting store
  // never retires, so its entry is never committed and the flush of its trap drops it. The
  // allocation therefore waits for the region decode of the address only (od_pmp checks the
  // E2 address).
  assign store_ok = e1_valid_i && e1_store_i && (in_x || in_y);
  assign sb_alloc = store_ok && !e1_stall_i && !e1_kill_i;

  // One lookup per word the load touches: the (X) access's word and the next one (its bytes
  // be_hi, none for a load that ends in its word), the Y half's word and the next one (none
  // for a load that is not a dual load).
  assign lk_tcm[LkFirst] = tcm_sel;
  assign lk_waddr[LkFirst] = addr[31:2];
  assign lk_be[LkFirst] = be;
  assign lk_tcm[LkSecond] = tcm_sel;
  assign lk_waddr[LkSecond] = waddr_hi;
  assign lk_be[LkSecond] = be_hi;
  assign lk_tcm[LkYFirst] = TcmY;
  assign lk_waddr[LkYFirst] = e1_addr_y_i[31:2];
  assign lk_be[LkYFirst] = e1_dual_i ? be_y : 4'b0000;
  assign lk_tcm[LkYSecond] = TcmY;
  assign lk_waddr[LkYSecond] = y_waddr_hi;
  assign lk_be[LkYSecond] = e1_dual_i ? be_y_hi : 4'b0000;

  od_store_buffer #(
    .Cfg    (Cfg),
    .Lookups(Lookups)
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
    .lookup_tcm_i     (lk_tcm),
    .lookup_waddr_i   (lk_waddr),
    .lookup_be_i      (lk_be),
    .lookup_cover_o   (lk_cover),
    .lookup_wdata_o   (lk_wdata),
    .empty_o          (sb_tcm_empty),
    .full_o           (sb_full_o),
    .almost_full_o    (sb_almost_full_o)
  );

  assign sb_empty_o = sb_tcm_empty && !biu_wr_pending_i;

  // ------------------------------------------------------------------------------------------
  // DTCM requests, decided from flops: a live load reads every DTCM port whose banks it
  // claims in each cycle E1 advances, and the next row on the second read port of a DTCM
  // whose two banks it claims for that, whatever its late address, region, alignment or
  // store-buffer hit (a TCM read has no side effect; an address outside that TCM is answered
  // with an error the load ignores, a second read outside it is refused and never answered,
  // and a store-buffer hit takes its bytes in E2). So the address adders and the store-buffer
  // lookup reach only the RAM addresses and E2 registers, never a request, a drain or a
  // grant. The read of E1 has priority over the drain on its port; the drain goes when the E1
  // load does not read that port and never requests a refused bank.
  // ------------------------------------------------------------------------------------------
  logic ld_go;
  logic read_go;
  logic read_x;
  logic read_y;
  logic read_next_x;
  logic read_next_y;
  logic drain_x;
  logic drain_y;

  assign ld_go = ld_live && !e1_stall_i;
  assign read_x = ld_go && (ld_claim_x != '0);
  assign read_y = ld_go && (ld_claim_y != '0);
  assign read_next_x = ld_go && ld_next_x;
  assign read_next_y = ld_go && ld_next_y;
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

  // A read of a whole row on the second port.
  function automatic tcm_req_t row_read(input logic read, input logic [28:0] row);
    tcm_req_t req;
    req = '0;
    req.req = read;
    req.addr = {row, 3'b000};
    req.be = '1;
    return req;
  endfunction

  assign xdtcm_req_o = tcm_request(read_x, drain_x, addr[31:2], sb_drain_waddr, sb_drain_be,
                                   sb_drain_wdata);
  assign ydtcm_req_o = tcm_request(read_y, drain_y, e1_dual_i ? e1_addr_y_i[31:2] : addr[31:2],
                                   sb_drain_waddr, sb_drain_be, sb_drain_wdata);
  assign xdtcm_next_req_o = row_read(read_next_x, row_next);
  assign ydtcm_next_req_o = row_read(read_next_y, e1_dual_i ? e1_y_next_row_i : row_next);

  // ------------------------------------------------------------------------------------------
  // E2 registers: what the load in E2 needs to pick and align its data
  // ------------------------------------------------------------------------------------------
  logic         e2_read_q;    // the (X) access read a DTCM
  logic         e2_read_y_q;  // the Y half of a dual load read the Y DTCM
  logic         e2_cross_q;   // ... the (X) access takes bytes of the next row
  logic         e2_cross_y_q; // ... the Y half does
  logic [3:0]   e2_be_hi_q;   // bytes of the (X) access in its next word
  logic         e2_tcm_q;
  logic [2:0]   e2_offset_q;
  od_mem_size_e e2_size_q;
  logic         e2_unsigned_q;
  logic [29:0]  e2_waddr_hi_q;
  logic [2:0]   e2_offset_y_q;
  logic [31:0]  e2_addr_y_q;
  logic [29:0]  e2_waddr_y_hi_q;
  logic [3:0]   e2_fwd_be_q   [Lookups];  // per byte: taken from the store buffer
  logic [31:0]  e2_fwd_data_q [Lookups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_read_q <= 1'b0;
      e2_read_y_q <= 1'b0;
      e2_cross_q <= 1'b0;
      e2_cross_y_q <= 1'b0;
      e2_be_hi_q <= '0;
    end else begin
      e2_read_q <= read_go;
      e2_read_y_q <= ld_go && e1_dual_i;
      // (a load whose next row is past its DTCM's end traps and reads no next row)
      e2_cross_q <= read_go && row_cross && !misaligned;
      e2_cross_y_q <= ld_go && e1_dual_i && y_cross && !y_misaligned;
      e2_be_hi_q <= read_go ? be_hi : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_go) begin
      e2_tcm_q <= tcm_sel;
      e2_offset_q <= addr[2:0];
      e2_size_q <= e1_size_i;
      e2_unsigned_q <= e1_unsigned_i;
      e2_waddr_hi_q <= waddr_hi;
    end
  end

  // The store-buffer bytes and their per-byte select, loaded whenever a live load leaves E1
  // (an enable from flops; the late lookup reaches the data inputs only). A load that reads
  // no DTCM does not use them.
  always_ff @(posedge clk_i) begin
    if (ld_go) begin
      for (int unsigned k = 0; k < Lookups; k++) begin
        e2_fwd_be_q[k] <= lk_cover[k];
        e2_fwd_data_q[k] <= lk_wdata[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld_go && e1_dual_i) begin
      e2_offset_y_q <= e1_addr_y_i[2:0];
      e2_addr_y_q <= e1_addr_y_i;
      e2_waddr_y_hi_q <= y_waddr_hi;
    end
  end

  assign e2_waddr_hi_o = e2_waddr_hi_q;
  assign e2_dual_o = e2_read_y_q;
  assign e2_addr_y_o = e2_addr_y_q;
  assign e2_waddr_y_hi_o = e2_waddr_y_hi_q;

  // ------------------------------------------------------------------------------------------
  // E2: data return, merge, alignment, extension
  // ------------------------------------------------------------------------------------------
  // A word with the bytes the store buffer covers replaced by its bytes: the youngest older
  // store of each byte is in the buffer where an entry writes it, else in the DTCM.
  function automatic logic [31:0] merge_bytes(input logic [31:0] tcm, input logic [3:0] fwd_be,
                                              input logic [31:0] fwd_data);
    logic [31:0] word;
    for (int unsigned b = 0; b < 4; b++) begin
      word[8*b+:8] = fwd_be[b] ? fwd_data[8*b+:8] : tcm[8*b+:8];
    end
    return word;
  endfunction

  // The two words of an access from the row at its address (lo) and the next row (hi): the
  // word at offset[2] and the one after it, each merged per byte with its lookup's bytes.
  function automatic logic [63:0] two_words(
      input logic [63:0] lo, input logic [31:0] hi, input logic upper, input logic [3:0] fwd0,
      input logic [31:0] fwd0_data, input logic [3:0] fwd1, input logic [31:0] fwd1_data);
    logic [31:0] first;
    logic [31:0] second;
    first = upper ? lo[63:32] : lo[31:0];
    second = upper ? hi : lo[63:32];
    return {merge_bytes(second, fwd1, fwd1_data), merge_bytes(first, fwd0, fwd0_data)};
  endfunction

  logic [63:0] rdata64;
  logic [31:0] rdata_next;   // the lower word of the next row: the only one a load reaches
  logic        rvalid;
  logic        rvalid_next;
  logic        rerr;
  logic [63:0] words;     // {next word, word} of the (X) access
  logic [63:0] words_y;   // ... of the Y half
  logic [31:0] shifted;
  logic [31:0] shifted_y;

  assign rdata64 = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.rdata : xdtcm_rsp_i.rdata;
  assign rdata_next = (e2_tcm_q == TcmY) ? ydtcm_next_rsp_i.rdata[31:0] :
                                           xdtcm_next_rsp_i.rdata[31:0];
  assign rvalid = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.rvalid : xdtcm_rsp_i.rvalid;
  assign rvalid_next = (e2_tcm_q == TcmY) ? ydtcm_next_rsp_i.rvalid : xdtcm_next_rsp_i.rvalid;
  assign rerr = (e2_tcm_q == TcmY) ? ydtcm_rsp_i.err : xdtcm_rsp_i.err;

  assign words = two_words(rdata64, rdata_next, e2_offset_q[2], e2_fwd_be_q[LkFirst],
                           e2_fwd_data_q[LkFirst], e2_fwd_be_q[LkSecond],
                           e2_fwd_data_q[LkSecond]);
  assign words_y = two_words(ydtcm_rsp_i.rdata, ydtcm_next_rsp_i.rdata[31:0], e2_offset_y_q[2],
                             e2_fwd_be_q[LkYFirst], e2_fwd_data_q[LkYFirst],
                             e2_fwd_be_q[LkYSecond], e2_fwd_data_q[LkYSecond]);
  assign shifted = 32'(words >> {e2_offset_q[1:0], 3'b000});
  assign shifted_y = 32'(words_y >> {e2_offset_y_q[1:0], 3'b000});
  assign e2_word_o = words[31:0];
  assign e2_word_hi_o = words[63:32];
  assign e2_rmask_hi_o = e2_be_hi_q;
  assign e2_err_o = (e2_read_q && rvalid && rerr) ||
                    (e2_read_y_q && ydtcm_rsp_i.rvalid && ydtcm_rsp_i.err);
  assign e2_word_y_o = shifted_y;

  always_comb begin
    unique case (e2_size_q)
      MEM_B: e2_rdata_o = {{24{shifted[7] && !e2_unsigned_q}}, shifted[7:0]};
      MEM_H: e2_rdata_o = {{16{shifted[15] && !e2_unsigned_q}}, shifted[15:0]};
      default: e2_rdata_o = shifted;
    endcase
  end

  // The next row's response carries no error (a second read outside the TCM is refused), its
  // upper word is never needed and its grant is not read: the claims make it certain.
  logic unused_next_rsp;
  assign unused_next_rsp = ^{xdtcm_next_rsp_i.err, xdtcm_next_rsp_i.gnt, ydtcm_next_rsp_i.err,
                             ydtcm_next_rsp_i.gnt, xdtcm_next_rsp_i.rdata[63:32],
                             ydtcm_next_rsp_i.rdata[63:32]};

  if (Banks < 2) begin : gen_banks_check
    $fatal(1, "od_lsu: a load into the next row needs the DTCMs' two banks (Cfg.tcm_banks)");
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
  // A load performed past its word lies wholly in the DTCM it reads.
  a_unaligned_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && (be_hi != '0)) || (tcm_sel == TcmY ? whole_y : whole_x)));
  // A load that runs into the next row reads it on that DTCM's second port, whose claims
  // cover both banks; so does the Y half of a dual load.
  a_cross_reads_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && row_cross && !e1_stall_i) ||
     (tcm_sel == TcmY ? (read_next_y && read_y) : (read_next_x && read_x))));
  a_cross_y_reads_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && e1_dual_i && y_cross && !e1_stall_i) || (read_next_y && read_y)));
  // A second read is made only beside a read of the core port (so on the other bank).
  a_next_x_beside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!read_next_x || read_x));
  a_next_y_beside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!read_next_y || read_y));
  // The next row a load takes bytes from returns in E2.
  a_next_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!e2_cross_q || rvalid_next));
  a_next_y_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!e2_cross_y_q || ydtcm_next_rsp_i.rvalid));
  // The second word of an access is the next word.
  a_waddr_hi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(load_ok && (be_hi != '0)) || (waddr_hi == addr[31:2] + 30'd1)));

  function automatic logic in_x_req(input logic [31:0] a);
    return od_in_region(a, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  endfunction
  function automatic logic in_y_req(input logic [31:0] a);
    return od_in_region(a, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  endfunction
`endif

endmodule
