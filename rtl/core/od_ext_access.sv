// od_ext_access: loads and stores of pipe 0 outside the DTCMs (peripheral region, ITCM, AXI).
//
// Loads: the request leaves from the E2 registers when e2_issue_ok_i (nothing older can flush
// it, from flops) and PMP allows the registered address, else from the W registers in the
// first W cycle with w_issue_ok_i and no w_irq_req_i. A grant sets pend_q only. The response,
// registered by its port (peripheral and ITCM: the cycle after the grant; AXI: one cycle after
// the R beat), is presented on rsp_o and loaded into the W register; done_q follows, and the
// load retires from the W register in the next cycle. w_wait_o (flops) holds W until then. A
// load the W stage abandons (abandon_i: an entry or halt taken before it, never in a cycle its
// request may leave; memory loads only once issued) clears pend_q; its late AXI data is dropped
// by the bus interface unit (biu_abandon_o, a flop, one cycle later), an ITCM one is ignored.
// Stores: a peripheral store is written from the W registers as it retires; an AXI or ITCM
// store enters the write queue (Cfg.wq_entries) as it retires and waits at W while the queue
// is full. The queue drains in order: an AXI store to the bus interface unit on a write grant,
// an ITCM store to the ITCM's core port when its bank is not refused. Ordering: an ITCM load
// waits while the queue holds an ITCM store, an AXI load while it holds an AXI store (the bus
// interface unit orders it behind the writes awaiting B). e2_wait_o, w_wait_o: the E1 stall
// terms, from flops.
module od_ext_access
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type req_t = od_tcm_req_t,
  parameter type rsp_t = od_tcm_rsp_t,
  parameter type biu_req_t = od_biu_req_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  // E2: the pipe-0 external access (E2 registers, no earlier exception) and its PMP check
  input  logic         e2_valid_i,
  input  logic         e2_store_i,
  input  logic         e2_periph_i,
  input  logic         e2_itcm_i,
  input  logic [31:2]  e2_addr_i,       // word address
  input  logic [3:0]   e2_be_i,
  input  logic         e2_pmp_fault_i,
  input  logic         e2_issue_ok_i,   // nothing older can flush it (flops)
  // W: the pipe-0 external access (W registers, no exception)
  input  logic         w_valid_i,
  input  logic         w_store_i,
  input  logic         w_periph_i,
  input  logic         w_itcm_i,
  input  logic         w_device_i,
  input  logic [31:0]  w_addr_i,
  input  od_mem_size_e w_size_i,
  input  logic         w_unsigned_i,
  input  logic [3:0]   w_be_i,
  input  logic [31:0]  w_wdata_i,
  input  logic         w_issue_ok_i,    // no halt request (flops)
  input  logic         w_irq_req_i,     // a boundary of W takes an interrupt entry (flops)
  input  logic         priv_m_i,        // loads and stores in machine mode (AxPROT[0])
  input  logic         abandon_i,       // the W load leaves W without retiring (late)
  // pipeline
  output logic         e2_wait_o,       // E2 access that will wait at W (flops)
  output logic         w_wait_o,        // the W access holds W this cycle (flops)
  output logic         w_abandonable_o, // the W load may be abandoned (flops)
  output logic         rsp_o,           // response of the W load: load the W register
  output logic [31:0]  rdata_o,         // ... aligned and extended
  output logic [31:0]  word_o,          // ... the 32-bit word read
  output logic         err_o,           // ... error response: precise load access fault
  output logic         wq_empty_o,      // the write queue is empty
  // core-local peripheral registers
  output req_t         periph_req_o,
  input  rsp_t         periph_rsp_i,
  // ITCM core port (data side)
  output req_t         itcm_req_o,
  input  rsp_t         itcm_rsp_i,
  // bus interface unit, data side
  output biu_req_t     biu_req_o,
  input  rsp_t         biu_rsp_i,
  output logic         biu_abandon_o    // the outstanding data read is abandoned (flop)
);

  localparam int unsigned WqN = Cfg.wq_entries;
  localparam int unsigned WqCntW = $clog2(WqN + 1);

  if (WqN < 1) begin : gen_wq_check
    $fatal(1, "od_ext_access: Cfg.wq_entries must be at least 1");
  end

  typedef struct packed {
    logic                   itcm;
    logic                   priv_m;
    logic [31:0]            addr;
    logic [FETCH_BYTES-1:0] be;
    logic [FETCH_W-1:0]     wdata;
  } wq_entry_t;

  // ------------------------------------------------------------------------------------------
  // Write queue
  // ------------------------------------------------------------------------------------------
  wq_entry_t         wq_in;
  wq_entry_t         wq_head;
  logic              wq_push;
  logic              wq_ready;
  logic              wq_valid;
  logic              wq_pop;
  logic [WqCntW-1:0] wq_usage;
  logic [WqCntW-1:0] wq_itcm_q;   // ITCM stores in the queue
  logic              w_queued;    // the W access is a store for the queue
  logic              wq_room;     // an E2 store finds room behind the W store

  assign w_queued = w_valid_i && w_store_i && !w_periph_i;
  // The push is the store's retirement, known from flops: a queued store with no exception
  // retires exactly when the queue has room (od_commit's retire agrees, asserted in od_stage_w).
  assign wq_push = w_queued && wq_ready;
  assign wq_in.itcm = w_itcm_i;
  assign wq_in.priv_m = priv_m_i;
  assign wq_in.addr = {w_addr_i[31:2], 2'b00};
  assign wq_in.be = w_addr_i[2] ? {w_be_i, 4'b0000} : {4'b0000, w_be_i};
  assign wq_in.wdata = {2{w_wdata_i}};

  od_fifo #(
    .Depth (WqN),
    .dtype (wq_entry_t)
  ) u_wq (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (wq_push),
    .in_ready_o  (wq_ready),
    .in_data_i   (wq_in),
    .out_valid_o (wq_valid),
    .out_ready_i (wq_pop),
    .out_data_o  (wq_head),
    .usage_o     (wq_usage)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_itcm_q <= '0;
    end else if ((wq_push && wq_in.itcm) != (wq_pop && wq_head.itcm)) begin
      wq_itcm_q <= (wq_push && wq_in.itcm) ? wq_itcm_q + 1'b1 : wq_itcm_q - 1'b1;
    end
  end

  // Room for an E2 store behind the W store: equality compares of the count (flops).
  assign wq_room = (wq_usage != WqCntW'(WqN)) && !(w_queued && (wq_usage == WqCntW'(WqN - 1)));
  assign wq_empty_o = !wq_valid;

  // ------------------------------------------------------------------------------------------
  // Loads: request from E2 or W, pending state, response
  // ------------------------------------------------------------------------------------------
  logic        pend_q;      // the W load's request has left; its response is awaited
  logic        done_q;      // the W register holds the W load's response
  logic        abandon_q;
  logic        w_load;      // the W access is a load without its response
  logic        from_w;      // the request comes from the W registers
  logic        ld_req;
  logic        ld_periph;
  logic        ld_itcm;
  logic        ld_axi;
  logic [31:2] ld_addr;
  logic [3:0]  ld_be;
  logic        ld_gnt;
  logic        ld_ok;       // the ordering rules let the load's request out
  logic        wq_axi;      // the queue holds an AXI store
  logic        pstore_q;    // a peripheral store was requested in the last cycle

  assign w_load = w_valid_i && !w_store_i && !done_q;
  // W holds an unissued load only with E2 empty (E1 stalls from its E2 cycle): one source.
  assign from_w = w_load && !pend_q;
  assign ld_periph = from_w ? w_periph_i : e2_periph_i;
  assign ld_itcm = from_w ? w_itcm_i : e2_itcm_i;
  assign ld_axi = !ld_periph && !ld_itcm;
  assign ld_addr = from_w ? w_addr_i[31:2] : e2_addr_i;
  assign ld_be = from_w ? w_be_i : e2_be_i;
  assign wq_axi = wq_valid && (wq_usage != WqCntW'(wq_itcm_q));
  // A peripheral load leaves at the earliest two cycles after a peripheral store's request:
  // the store is performed in the cycle after its request, and the interrupt controller's
  // effective priorities follow a pending-bit change one cycle later still.
  assign ld_ok = ld_periph ? !pstore_q : (ld_itcm ? (wq_itcm_q == '0) : !wq_axi);
  // At W the load is held back in every cycle in which an entry or a halt can be taken before
  // it (both decided from flops), so a grant and an abandon never share a cycle. The hold never
  // waits for an entry: w_irq_req_i is the trap unit's own condition, and with this load in W
  // (abandonable, no exception) every cycle with w_irq_req_i takes the entry and abandons the
  // load (asserted in od_commit); every cycle without w_issue_ok_i (a halt request) takes the
  // load out of W by the halt's flush or an entry (asserted in od_commit).
  assign ld_req = ld_ok && (from_w ? (w_issue_ok_i && !w_irq_req_i) :
                            (e2_valid_i && !e2_store_i && !e2_pmp_fault_i && e2_issue_ok_i));

  always_comb begin
    unique case ({
      ld_periph, ld_itcm
    })
      2'b10:   ld_gnt = periph_rsp_i.gnt;
      2'b01:   ld_gnt = itcm_rsp_i.gnt;
      default: ld_gnt = biu_rsp_i.gnt;
    endcase
  end

  // The response of the pending load, from its port's response flop.
  logic        rsp_valid;
  logic [63:0] rsp_data;
  logic        rsp_err;

  always_comb begin
    if (w_periph_i) begin
      rsp_valid = periph_rsp_i.rvalid;
      rsp_data = periph_rsp_i.rdata;
      rsp_err = periph_rsp_i.err;
    end else if (w_itcm_i) begin
      rsp_valid = itcm_rsp_i.rvalid;
      rsp_data = itcm_rsp_i.rdata;
      rsp_err = itcm_rsp_i.err;
    end else begin
      rsp_valid = biu_rsp_i.rvalid;
      rsp_data = biu_rsp_i.rdata;
      rsp_err = biu_rsp_i.err;
    end
  end

  // rsp_o, the W register's load enable, comes from flops only; the abandon of the same cycle
  // (late: the interrupt decision) only keeps done_q and pend_q from taking the response, and
  // the W register of an abandoned load is not read again.
  assign rsp_o = pend_q && w_valid_i && !w_store_i && rsp_valid;
  assign err_o = rsp_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      done_q <= 1'b0;
      abandon_q <= 1'b0;
      pstore_q <= 1'b0;
    end else begin
      pstore_q <= w_valid_i && w_store_i && w_periph_i;
      done_q <= rsp_o && !abandon_i;
      abandon_q <= abandon_i && pend_q && !w_periph_i && !w_itcm_i && !rsp_valid;
      if (rsp_o || abandon_i) begin
        pend_q <= 1'b0;
      end else if (ld_req && ld_gnt) begin
        pend_q <= 1'b1;
      end
    end
  end

  assign biu_abandon_o = abandon_q;

  assign w_wait_o = w_valid_i && (w_store_i ? (w_queued && !wq_ready) : !done_q);
  assign e2_wait_o = e2_valid_i && (!e2_store_i || (!e2_periph_i && !wq_room));
  assign w_abandonable_o = w_load && (!pend_q || !w_device_i);

  // ------------------------------------------------------------------------------------------
  // Ports: one request per port and cycle (loads and stores never compete for one: a load
  // waits for the queue's stores of its port and for a peripheral store in W)
  // ------------------------------------------------------------------------------------------
  logic wq_drain_itcm;
  logic wq_drain_axi;

  assign wq_drain_itcm = wq_valid && wq_head.itcm;
  assign wq_drain_axi = wq_valid && !wq_head.itcm;
  assign wq_pop = wq_drain_itcm ? itcm_rsp_i.gnt : (wq_drain_axi && biu_rsp_i.gnt);

  // Each port takes a store (the W store, the queue's head) or else the load's request, in
  // the queue's entry form.
  wq_entry_t ld_ent;
  logic      periph_st;

  assign ld_ent = '{itcm: ld_itcm, priv_m: priv_m_i, addr: {ld_addr, 2'b00},
                    be: ld_addr[2] ? {ld_be, 4'b0000} : {4'b0000, ld_be}, wdata: '0};
  assign periph_st = w_valid_i && w_store_i && w_periph_i;

  // (the entry's ITCM and privilege fields are not part of a port request)
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_t port_req(input logic req, input logic we, input wq_entry_t e);
    req_t r;
    r = '0;
    r.req = req;
    r.we = we;
    r.addr = e.addr;
    r.be = e.be;
    r.wdata = e.wdata;
    return r;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    periph_req_o = port_req(periph_st || (ld_req && ld_periph), periph_st,
                            periph_st ? wq_in : ld_ent);
    itcm_req_o = port_req(wq_drain_itcm || (ld_req && ld_itcm), wq_drain_itcm,
                          wq_drain_itcm ? wq_head : ld_ent);
    biu_req_o = '0;
    biu_req_o.req = wq_drain_axi || (ld_req && ld_axi);
    biu_req_o.we = wq_drain_axi;
    biu_req_o.addr = wq_drain_axi ? wq_head.addr : ld_ent.addr;
    biu_req_o.be = wq_drain_axi ? wq_head.be : ld_ent.be;
    biu_req_o.wdata = wq_head.wdata;
    biu_req_o.priv_m = wq_drain_axi ? wq_head.priv_m : priv_m_i;
  end

  // Load data: the word of the beat, aligned and extended.
  logic [31:0] shifted;

  assign word_o = w_addr_i[2] ? rsp_data[63:32] : rsp_data[31:0];
  assign shifted = word_o >> {w_addr_i[1:0], 3'b000};

  always_comb begin
    unique case (w_size_i)
      MEM_B: rdata_o = {{24{shifted[7] && !w_unsigned_i}}, shifted[7:0]};
      MEM_H: rdata_o = {{16{shifted[15] && !w_unsigned_i}}, shifted[15:0]};
      default: rdata_o = shifted;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // The reset is the asynchronous reset of the flops and the disable of the checks.
  /* verilator lint_off SYNCASYNCNET */
  // A pending load is the W instruction: it stays in W until its response or its abandon.
  a_pend_in_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pend_q || (w_valid_i && !w_store_i)));
  // The peripheral port always grants and answers a read in the next cycle.
  a_periph_gnt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!periph_req_o.req || periph_rsp_i.gnt));
  a_periph_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(pend_q && w_periph_i) || periph_rsp_i.rvalid));
  // W holds an unissued load only with no E2 access to issue.
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(from_w && e2_valid_i)));
  // A load is never granted in a cycle in which it is abandoned: the port would keep a read
  // that no load owns (a device read performed twice, a memory beat given to a later load).
  a_no_gnt_abandon :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(ld_req && ld_gnt && abandon_i)));
  // Only a load in W that has not left, or a load from memory, is abandoned.
  a_abandon_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!abandon_i || w_abandonable_o));
  // The write-queue ITCM count never exceeds the queue's usage.
  a_wq_itcm_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wq_itcm_q <= wq_usage));
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(
      {pend_q, done_q, w_wait_o, e2_wait_o, periph_req_o.req, itcm_req_o.req, biu_req_o.req}
  )));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
