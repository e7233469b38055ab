// od_debug_mem: routes the debugger's memory accesses to the TCMs and, through the BIU, to AXI.
//
// Debugger port (dbg_req_i/dbg_rsp_o, from od_debug_core): req held until gnt; every granted
// access, read or write, answers with one rvalid (err, rdata) one or more cycles later. TCM
// addresses go to that TCM's slave port, shared with the AXI slave by a round-robin arbiter per
// port (od_tcm_port_arb, requester 0 the AXI slave, 1 the debugger): a requester the TCM refused
// keeps the port until granted, and each waits at most one grant of the other. A TCM read answers
// in the cycle after its grant with the TCM's data; a TCM write with rvalid alone. The core-local
// peripheral region answers err at once (gnt, then rvalid with err). Any other address goes to the
// BIU's data port, where the core's requests have priority (the core is halted, so it does not
// compete; its reads still outstanding are answered first, in order, tracked per read in a FIFO of
// owners). A debugger write is offered only when no write is pending and answers once every B has
// returned (wr_pending low), with err when a bus-error event came meanwhile; that event is kept off
// bus_err_o. The debugger raises a new request while its AXI access is still open (read without
// data, write without its B) only after it abandoned that access (timeout): the open read then
// counts as stale, and as many debugger read responses as there are stale reads are dropped (the
// BIU answers reads in order); an abandoned write's B and bus-error event are dropped until
// wr_pending falls. So a response that never comes blocks no later access. Latency: TCM 1 cycle
// after the grant; AXI as the BIU. All outputs are combinational from the inputs and registers; gnt
// follows the TCM's or the BIU's combinational gnt.
module od_debug_mem
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  parameter type biu_req_t = od_biu_req_t,
  localparam int unsigned NumTcm = 3
) (
  input  logic     clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // debugger memory port (32-bit accesses in a 64-bit TCM-style request)
  input  tcm_req_t dbg_req_i,
  output tcm_rsp_t dbg_rsp_o,
  // the AXI slave's requests to the ITCM, X DTCM and Y DTCM slave ports
  input  tcm_req_t axi_tcm_req_i [NumTcm],
  output tcm_rsp_t axi_tcm_rsp_o [NumTcm],
  // the TCM slave ports
  output tcm_req_t tcm_req_o     [NumTcm],
  input  tcm_rsp_t tcm_rsp_i     [NumTcm],
  // the core's data side of the BIU
  input  biu_req_t core_biu_req_i,
  output tcm_rsp_t core_biu_rsp_o,
  // the BIU's data port, its write status and its bus-error event
  output biu_req_t biu_req_o,
  input  tcm_rsp_t biu_rsp_i,
  input  logic     biu_wr_pending_i,
  input  logic     biu_bus_err_i,
  // the bus-error event of the core's writes (the debugger's own are answered by err)
  output logic     bus_err_o
);

  localparam int unsigned PeriphBytes = 64 * 1024;  // the core-local peripheral region
  localparam int unsigned MaxReads = Cfg.axi_max_reads;
  // Owner entries: the BIU frees a read credit at the R handshake and presents rvalid in the
  // next cycle, so one more read than the credits can be granted before the oldest pops.
  localparam int unsigned OwnDepth = MaxReads + 1;
  localparam int unsigned OwnCntW = $clog2(OwnDepth + 1);
  localparam int unsigned AxiIdx = 0;  // requester index of the AXI slave per TCM port
  localparam int unsigned DbgIdx = 1;  // requester index of the debugger per TCM port

  if (MaxReads < 1) begin : gen_reads_check
    $fatal(1, "od_debug_mem: Cfg.axi_max_reads must be at least 1");
  end

  // ------------------------------------------------------------------------------------------
  // Address decode and the open-access state
  // ------------------------------------------------------------------------------------------
  logic [NumTcm-1:0] dbg_tcm_sel;
  logic              dbg_periph;
  logic              dbg_axi;
  logic              dbg_rd_open_q;  // debugger read granted by the BIU, data not yet back
  logic              dbg_rd_open_d;
  logic              dbg_wr_open_q;  // debugger write granted by the BIU, B not all back
  logic              dbg_wr_open_d;
  logic              dbg_wr_err_q;   // a bus-error event came while the write was open
  logic              dbg_wr_err_d;
  logic              dbg_wr_stale_q;  // an abandoned write's B has not all returned
  logic              dbg_wr_stale_d;
  logic [OwnCntW-1:0] dbg_rd_stale_q;  // abandoned debugger reads whose data has not returned
  logic [OwnCntW-1:0] dbg_rd_stale_d;
  logic              abandon;         // a new request while an AXI access is still open
  logic              dbg_free;

  assign dbg_tcm_sel[0] = od_in_region(dbg_req_i.addr, Cfg.itcm_base, Cfg.itcm_bytes);
  assign dbg_tcm_sel[1] = od_in_region(dbg_req_i.addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
  assign dbg_tcm_sel[2] = od_in_region(dbg_req_i.addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  assign dbg_periph = od_in_region(dbg_req_i.addr, Cfg.periph_base, PeriphBytes);
  assign dbg_axi = (dbg_tcm_sel == '0) && !dbg_periph;

  assign abandon = dbg_req_i.req && (dbg_rd_open_q || dbg_wr_open_q);
  assign dbg_free = dbg_req_i.req;

  // ------------------------------------------------------------------------------------------
  // TCM slave ports: round-robin between the AXI slave and the debugger
  // ------------------------------------------------------------------------------------------
  logic [NumTcm-1:0] tcm_dbg_gnt;
  logic [NumTcm-1:0] tcm_own_q;  // the debugger was granted this port in the last cycle
  logic              tcm_own_we_q;

  for (genvar t = 0; t < NumTcm; t++) begin : gen_tcm
    logic [1:0] req;
    logic [1:0] arb_gnt;

    assign req[AxiIdx] = axi_tcm_req_i[t].req;
    assign req[DbgIdx] = dbg_free && dbg_tcm_sel[t];

    // A requester the TCM refused keeps the port (a withdrawn debugger request, at a timeout,
    // drops it).
    od_tcm_port_arb u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .accept_i (tcm_rsp_i[t].gnt),
      .gnt_o    (arb_gnt)
    );

    assign tcm_req_o[t] = arb_gnt[DbgIdx] ? dbg_req_i : axi_tcm_req_i[t];
    assign tcm_dbg_gnt[t] = arb_gnt[DbgIdx] && tcm_rsp_i[t].gnt;

    always_comb begin
      axi_tcm_rsp_o[t] = tcm_rsp_i[t];
      axi_tcm_rsp_o[t].gnt = tcm_rsp_i[t].gnt && arb_gnt[AxiIdx];
      axi_tcm_rsp_o[t].rvalid = tcm_rsp_i[t].rvalid && !tcm_own_q[t];
    end
  end

  // ------------------------------------------------------------------------------------------
  // BIU data port: the core first; the debugger's read owners in order
  // ------------------------------------------------------------------------------------------
  biu_req_t          dbg_biu_req;
  logic              dbg_biu_want;
  logic              dbg_biu_gnt;
  logic              biu_rd_gnt;
  logic              own_in_ready;
  logic              own_valid;
  logic              own_dbg;  // the oldest outstanding data read is the debugger's
  logic [OwnCntW-1:0] own_usage;
  logic              rsp_dbg;
  logic              rsp_core;

  always_comb begin
    dbg_biu_req = '0;
    dbg_biu_req.req = 1'b1;
    dbg_biu_req.we = dbg_req_i.we;
    dbg_biu_req.addr = dbg_req_i.addr;
    dbg_biu_req.wdata = dbg_req_i.wdata;
    dbg_biu_req.be = dbg_req_i.be;
    dbg_biu_req.priv_m = 1'b1;
  end

  // A debugger write waits for the earlier writes' B, so that every B until wr_pending falls
  // is its own.
  assign dbg_biu_want = dbg_free && dbg_axi && !core_biu_req_i.req &&
                        (!dbg_req_i.we || !biu_wr_pending_i);
  assign biu_req_o = core_biu_req_i.req ? core_biu_req_i :
                     (dbg_biu_want ? dbg_biu_req : '0);
  assign dbg_biu_gnt = dbg_biu_want && biu_rsp_i.gnt;
  assign biu_rd_gnt = biu_rsp_i.gnt && !biu_req_o.we;

  od_fifo #(
    .Depth (OwnDepth),
    .dtype (logic)
  ) u_owner_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (biu_rd_gnt),
    .in_ready_o  (own_in_ready),
    .in_data_i   (!core_biu_req_i.req),
    .out_valid_o (own_valid),
    .out_ready_i (biu_rsp_i.rvalid),
    .out_data_o  (own_dbg),
    .usage_o     (own_usage)
  );

  assign rsp_dbg = biu_rsp_i.rvalid && own_dbg;
  assign rsp_core = biu_rsp_i.rvalid && !own_dbg;

  always_comb begin
    core_biu_rsp_o = biu_rsp_i;
    core_biu_rsp_o.gnt = biu_rsp_i.gnt && core_biu_req_i.req;
    core_biu_rsp_o.rvalid = rsp_core;
  end

  // ------------------------------------------------------------------------------------------
  // Open debugger accesses to AXI
  // ------------------------------------------------------------------------------------------
  logic wr_done;
  logic rsp_stale;  // the debugger-owned read data belongs to an abandoned read

  assign wr_done = dbg_wr_open_q && !abandon && !biu_wr_pending_i;
  assign rsp_stale = rsp_dbg && ((dbg_rd_stale_q != '0) || !dbg_rd_open_q || abandon);

  always_comb begin
    dbg_rd_open_d = dbg_rd_open_q;
    dbg_rd_stale_d = dbg_rd_stale_q;
    // The oldest debugger read returns: a stale one first, else the open one.
    if (rsp_dbg && (dbg_rd_stale_q != '0)) begin
      dbg_rd_stale_d = dbg_rd_stale_q - 1'b1;
    end else if (rsp_dbg) begin
      dbg_rd_open_d = 1'b0;
    end
    // An abandoned open read whose data did not return in this cycle becomes stale.
    if (abandon && dbg_rd_open_q && !(rsp_dbg && (dbg_rd_stale_q == '0))) begin
      dbg_rd_open_d = 1'b0;
      dbg_rd_stale_d = dbg_rd_stale_d + 1'b1;
    end else if (abandon) begin
      dbg_rd_open_d = 1'b0;
    end
    if (dbg_biu_gnt && !dbg_req_i.we) begin
      dbg_rd_open_d = 1'b1;
    end
  end

  always_comb begin
    dbg_wr_open_d = dbg_wr_open_q;
    dbg_wr_err_d = dbg_wr_err_q;
    dbg_wr_stale_d = dbg_wr_stale_q && biu_wr_pending_i;
    if (abandon && dbg_wr_open_q) begin
      dbg_wr_open_d = 1'b0;
      dbg_wr_stale_d = biu_wr_pending_i;
    end else if (wr_done) begin
      dbg_wr_open_d = 1'b0;
    end else if (dbg_wr_open_q && biu_bus_err_i) begin
      dbg_wr_err_d = 1'b1;
    end
    if (dbg_biu_gnt && dbg_req_i.we) begin
      dbg_wr_open_d = 1'b1;
      dbg_wr_err_d = 1'b0;
    end
  end

  assign bus_err_o = biu_bus_err_i && !dbg_wr_open_q && !dbg_wr_stale_q;

  // ------------------------------------------------------------------------------------------
  // Responses to the debugger
  // ------------------------------------------------------------------------------------------
  logic periph_gnt;
  logic periph_q;

  assign periph_gnt = dbg_free && dbg_periph;

  always_comb begin
    dbg_rsp_o = '0;
    dbg_rsp_o.gnt = (tcm_dbg_gnt != '0) || dbg_biu_gnt || periph_gnt;
    for (int unsigned t = 0; t < NumTcm; t++) begin
      if (tcm_own_q[t]) begin
        dbg_rsp_o.rvalid = 1'b1;
        dbg_rsp_o.rdata = tcm_rsp_i[t].rdata;
        dbg_rsp_o.err = !tcm_own_we_q && tcm_rsp_i[t].err;
      end
    end
    if (rsp_dbg && !rsp_stale) begin
      dbg_rsp_o.rvalid = 1'b1;
      dbg_rsp_o.rdata = biu_rsp_i.rdata;
      dbg_rsp_o.err = biu_rsp_i.err;
    end
    if (wr_done) begin
      dbg_rsp_o.rvalid = 1'b1;
      dbg_rsp_o.err = dbg_wr_err_q || biu_bus_err_i;
    end
    if (periph_q) begin
      dbg_rsp_o.rvalid = 1'b1;
      dbg_rsp_o.err = 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tcm_own_q <= '0;
      tcm_own_we_q <= 1'b0;
      periph_q <= 1'b0;
      dbg_rd_open_q <= 1'b0;
      dbg_wr_open_q <= 1'b0;
      dbg_wr_err_q <= 1'b0;
      dbg_wr_stale_q <= 1'b0;
      dbg_rd_stale_q <= '0;
    end else begin
      tcm_own_q <= tcm_dbg_gnt;
      tcm_own_we_q <= dbg_req_i.we;
      periph_q <= periph_gnt;
      dbg_rd_open_q <= dbg_rd_open_d;
      dbg_wr_open_q <= dbg_wr_open_d;
      dbg_wr_err_q <= dbg_wr_err_d;
      dbg_wr_stale_q <= dbg_wr_stale_d;
      dbg_rd_stale_q <= dbg_rd_stale_d;
    end
  end

  logic unused_own;
  assign unused_own = ^{own_in_ready, own_valid, own_usage};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  logic [1:0] axi_wait_q[NumTcm];  // debugger grants of a port while the AXI slave waits

  for (genvar t = 0; t < NumTcm; t++) begin : gen_fair
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        axi_wait_q[t] <= '0;
      end else if (!axi_tcm_req_i[t].req || axi_tcm_rsp_o[t].gnt) begin
        axi_wait_q[t] <= '0;
      end else if (tcm_dbg_gnt[t] && (axi_wait_q[t] != 2'd3)) begin
        axi_wait_q[t] <= axi_wait_q[t] + 1'b1;
      end
    end

    // Round robin: a waiting AXI slave request sees at most one debugger grant of its port.
    a_axi_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (axi_wait_q[t] <= 2'd1));
    a_tcm_one_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(tcm_dbg_gnt[t] && axi_tcm_rsp_o[t].gnt)));
  end

  // One debugger grant per cycle, only while it requests; one response per cycle.
  a_dbg_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {tcm_dbg_gnt, dbg_biu_gnt, periph_gnt}
  )));
  a_dbg_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dbg_rsp_o.gnt || dbg_req_i.req));
  a_dbg_rsp_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($onehot0(
      {tcm_own_q, rsp_dbg && !rsp_stale, wr_done, periph_q}
  )));
  // Stale reads are outstanding reads of the BIU: never more than its owner entries.
  a_stale_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(dbg_rd_stale_q) + 32'(dbg_rd_open_q) <= OwnDepth));
  // The owner FIFO has room for every read the BIU grants, and an rvalid has an owner.
  a_owner_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!biu_rd_gnt || own_in_ready));
  a_owner_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!biu_rsp_i.rvalid || own_valid));
  // One open debugger access to AXI at a time.
  a_dbg_open_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(dbg_rd_open_q && dbg_wr_open_q)));
`endif

endmodule
