// od_axi_slave_rd: read engine of the AXI4 slave, from the AR channel to the R channel.
//
// AR is registered (od_spill_reg) and accepted while fewer than Cfg.slv_max_ids read
// transactions are outstanding (from the AR handshake to the R handshake of the last beat).
// Bursts are processed in acceptance order. The burst registers issue one TCM read per cycle
// to the TCM that holds the burst's 4 KB page; a refused request is held (the TCM's gnt is
// combinational). A beat outside the three TCMs issues no TCM request and returns SLVERR with
// data 0; so does every beat of a burst that od_axi_burst_check refuses (every burst the
// protocol forbids). Read data returns one cycle after the grant and is pushed into the R
// FIFO; a beat is issued only while the FIFO has room for it and for the beat in flight, so
// R backpressure never loses data and never stalls a TCM response. Latency: AR handshake to
// the first R beat four cycles when the bank is free; then one beat per cycle.
// Handshakes: AXI4 valid/ready on AR and R; the R outputs come from the FIFO registers.
module od_axi_slave_rd
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter int unsigned IdW = AXI_SLV_ID_W,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned NumTcm = 3
) (
  input  logic               clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // AXI read address channel (the fields the slave uses)
  input  logic               ar_valid_i,
  output logic               ar_ready_o,
  input  logic [  IdW-1:0]   ar_id_i,
  input  logic [     31:0]   ar_addr_i,
  input  logic [      7:0]   ar_len_i,
  input  logic [      2:0]   ar_size_i,
  input  logic [      1:0]   ar_burst_i,
  // AXI read data channel
  output logic               r_valid_o,
  input  logic               r_ready_i,
  output logic [  IdW-1:0]   r_id_o,
  output logic [FETCH_W-1:0] r_data_o,
  output logic [      1:0]   r_resp_o,
  output logic               r_last_o,
  // TCM request of the current beat: tcm_sel_o selects ITCM, X DTCM, Y DTCM (one-hot);
  // tcm_gnt_i tells that the selected TCM slave port granted it this cycle
  output tcm_req_t           tcm_req_o,
  output logic [ NumTcm-1:0] tcm_sel_o,
  input  logic               tcm_gnt_i,
  // responses of the three TCM slave ports
  input  tcm_rsp_t           tcm_rsp_i [NumTcm]
);

  localparam int unsigned MaxTxn = Cfg.slv_max_ids;
  localparam int unsigned TxnW = od_clog2(MaxTxn + 1);
  // R FIFO entries: with R ready, one entry is popped while one is in flight and one issues,
  // so three entries give one beat per cycle, also when R ready returns after a stall.
  localparam int unsigned FifoDepth = 3;
  localparam int unsigned UsageW = $clog2(FifoDepth + 1);
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [31:0]    addr;
    logic [7:0]     len;
    logic [2:0]     size;
    logic [1:0]     burst;
  } ax_t;

  typedef struct packed {
    logic [IdW-1:0]     id;
    logic [FETCH_W-1:0] data;
    logic [1:0]         resp;
    logic               last;
  } r_entry_t;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  if (MaxTxn < 1) begin : gen_max_txn_check
    $fatal(1, "od_axi_slave_rd: Cfg.slv_max_ids must be at least 1");
  end
  if ((Cfg.itcm_bytes < 4096) || (Cfg.xdtcm_bytes < 4096) || (Cfg.ydtcm_bytes < 4096))
  begin : gen_page_check
    $fatal(1, "od_axi_slave_rd: each TCM must hold whole 4 KB pages");
  end

  // Target of a 4 KB page: a burst stays in one page, and each TCM holds whole pages, so
  // every beat of a burst has the target of its first beat.
  function automatic logic [NumTcm-1:0] tcm_decode(input logic [31:0] addr);
    tcm_decode[0] = od_in_region(addr, Cfg.itcm_base, Cfg.itcm_bytes);
    tcm_decode[1] = od_in_region(addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
    tcm_decode[2] = od_in_region(addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  endfunction

  // ------------------------------------------------------------------------------------------
  // AR register and outstanding-transaction count
  // ------------------------------------------------------------------------------------------
  ax_t                 ar_in;
  ax_t                 ar_out;
  logic                ar_room;
  logic                ar_spill_ready;
  logic                ar_out_valid;
  logic                ar_pop;
  logic                ar_push;
  logic                r_done;
  logic [    TxnW-1:0] txn_q;
  logic [    TxnW-1:0] txn_d;

  assign ar_in.id = ar_id_i;
  assign ar_in.addr = ar_addr_i;
  assign ar_in.len = ar_len_i;
  assign ar_in.size = ar_size_i;
  assign ar_in.burst = ar_burst_i;

  assign ar_room = (32'(txn_q) < MaxTxn);
  assign ar_ready_o = ar_spill_ready && ar_room;
  assign ar_push = ar_valid_i && ar_ready_o;

  od_spill_reg #(
    .dtype(ax_t)
  ) u_ar_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (ar_valid_i && ar_room),
    .in_ready_o  (ar_spill_ready),
    .in_data_i   (ar_in),
    .out_valid_o (ar_out_valid),
    .out_ready_i (ar_pop),
    .out_data_o  (ar_out)
  );

  assign r_done = r_valid_o && r_ready_i && r_last_o;

  always_comb begin
    txn_d = txn_q;
    if (ar_push && !r_done) begin
      txn_d = txn_q + 1'b1;
    end else if (r_done && !ar_push) begin
      txn_d = txn_q - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Burst registers: one beat per cycle
  // ------------------------------------------------------------------------------------------
  logic                busy_q;
  logic                busy_d;
  ax_t                 burst_q;
  logic [         7:0] left_q;     // beats left after the current one
  logic                last_q;  // left_q == 0, as a register: no compare before the TCM request
  logic [  NumTcm-1:0] tgt_q;      // target TCM, zero outside the three TCMs
  logic                refuse;  // a burst the protocol forbids
  logic [        31:0] next_addr;
  logic [AXI_STRB_W-1:0] lanes;
  logic [  UsageW-1:0] fifo_usage;
  logic                credit_ok;
  logic                beat_valid;
  logic                beat_in_range;
  logic                beat_done;
  logic                beat_last;
  logic                burst_end;
  logic                rsp_valid_q;

  // A beat may issue while the FIFO has room for it after the beat in flight. Both terms are
  // registers, so R ready has no combinational path to the TCM request.
  assign credit_ok = ((UsageW + 1)'(fifo_usage) + (UsageW + 1)'(rsp_valid_q))
                     < (UsageW + 1)'(FifoDepth);
  assign beat_valid = busy_q && credit_ok;
  assign beat_in_range = (tgt_q != '0);
  assign beat_done = beat_valid && (!beat_in_range || tcm_gnt_i);
  assign beat_last = last_q;
  assign burst_end = beat_done && beat_last;
  assign ar_pop = ar_out_valid && (!busy_q || burst_end);

  od_axi_burst #(
    .StrbW(AXI_STRB_W)
  ) u_burst (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .addr_i      (burst_q.addr),
    .len_i       (burst_q.len),
    .size_i      (burst_q.size),
    .burst_i     (burst_q.burst),
    .next_addr_o (next_addr),
    .lanes_o     (lanes)
  );

  always_comb begin
    busy_d = busy_q;
    if (ar_pop) begin
      busy_d = 1'b1;
    end else if (burst_end) begin
      busy_d = 1'b0;
    end
  end

  always_comb begin
    tcm_req_o = '0;
    tcm_req_o.req = beat_valid && beat_in_range;
    tcm_req_o.we = 1'b0;
    tcm_req_o.addr = {burst_q.addr[31:3], 3'b000};
    tcm_req_o.be = lanes;
  end

  assign tcm_sel_o = tgt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_q <= '0;
      busy_q <= 1'b0;
    end else begin
      txn_q <= txn_d;
      busy_q <= busy_d;
    end
  end

  // A refused burst gets no target: each of its beats answers SLVERR without a TCM access.
  od_axi_burst_check #(
    .StrbW(AXI_STRB_W)
  ) u_burst_check (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .addr_i   (ar_out.addr[11:0]),
    .len_i    (ar_out.len),
    .size_i   (ar_out.size),
    .burst_i  (ar_out.burst),
    .refuse_o (refuse)
  );

  // Datapath: loaded with a new burst, or stepped to the next beat.
  always_ff @(posedge clk_i) begin
    if (ar_pop) begin
      burst_q <= ar_out;
      left_q <= ar_out.len;
      last_q <= (ar_out.len == 8'd0);
      tgt_q <= refuse ? '0 : tcm_decode(ar_out.addr);
    end else if (beat_done) begin
      burst_q.addr <= next_addr;
      left_q <= left_q - 1'b1;
      last_q <= (left_q == 8'd1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Response stage: read data one cycle after the grant, into the R FIFO
  // ------------------------------------------------------------------------------------------
  logic [   IdW-1:0] rsp_id_q;
  logic              rsp_last_q;
  logic [NumTcm-1:0] rsp_tgt_q;
  logic [FETCH_W-1:0] rsp_rdata;
  logic              rsp_err;
  r_entry_t          fifo_in;
  r_entry_t          fifo_out;
  logic              fifo_in_ready;
  logic              unused_fifo_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= beat_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done) begin
      rsp_id_q <= burst_q.id;
      rsp_last_q <= beat_last;
      rsp_tgt_q <= tgt_q;
    end
  end

  always_comb begin
    rsp_rdata = '0;
    rsp_err = (rsp_tgt_q == '0);
    for (int unsigned p = 0; p < NumTcm; p++) begin
      if (rsp_tgt_q[p]) begin
        rsp_rdata = rsp_rdata | tcm_rsp_i[p].rdata;
        rsp_err = rsp_err | tcm_rsp_i[p].err;
      end
    end
  end

  always_comb begin
    fifo_in.id = rsp_id_q;
    fifo_in.data = rsp_err ? '0 : rsp_rdata;
    fifo_in.resp = rsp_err ? RespSlvErr : RespOkay;
    fifo_in.last = rsp_last_q;
  end

  od_fifo #(
    .Depth (FifoDepth),
    .dtype (r_entry_t)
  ) u_r_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (rsp_valid_q),
    .in_ready_o  (fifo_in_ready),
    .in_data_i   (fifo_in),
    .out_valid_o (r_valid_o),
    .out_ready_i (r_ready_i),
    .out_data_o  (fifo_out),
    .usage_o     (fifo_usage)
  );

  // The issue credit guarantees room; fifo_in_ready is checked by an assertion.
  assign unused_fifo_in_ready = fifo_in_ready;

  assign r_id_o = fifo_out.id;
  assign r_data_o = fifo_out.data;
  assign r_resp_o = fifo_out.resp;
  assign r_last_o = fifo_out.last;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  localparam int unsigned NumIds = 2 ** IdW;
  localparam int unsigned SlotW = od_clog2(MaxTxn);

  logic                r_hold_q;
  logic [   IdW-1:0]   r_id_prev_q;
  logic [FETCH_W-1:0]  r_data_prev_q;
  logic [      1:0]    r_resp_prev_q;
  logic                r_last_prev_q;
  logic                tcm_hold_q;
  tcm_req_t            tcm_req_prev_q;
  logic [ NumTcm-1:0]  tcm_sel_prev_q;
  logic [NumTcm-1:0]   rvalid_vec;
  logic [  TxnW-1:0]   id_cnt_q   [NumIds];
  logic [ NumIds-1:0]  id_busy;
  logic [   IdW-1:0]   ord_id_q   [MaxTxn];
  logic [      7:0]    ord_len_q  [MaxTxn];
  logic [  SlotW-1:0]  ord_wr_q;
  logic [  SlotW-1:0]  ord_rd_q;
  logic [      7:0]    r_beat_q;
  logic                r_beat;

  assign r_beat = r_valid_o && r_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_q <= 1'b0;
      tcm_hold_q <= 1'b0;
    end else begin
      r_hold_q <= r_valid_o && !r_ready_i;
      tcm_hold_q <= tcm_req_o.req && !tcm_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    r_id_prev_q <= r_id_o;
    r_data_prev_q <= r_data_o;
    r_resp_prev_q <= r_resp_o;
    r_last_prev_q <= r_last_o;
    tcm_req_prev_q <= tcm_req_o;
    tcm_sel_prev_q <= tcm_sel_o;
  end

  for (genvar p = 0; p < NumTcm; p++) begin : gen_rvalid
    assign rvalid_vec[p] = tcm_rsp_i[p].rvalid;
  end

  // Outstanding transactions per ID, and the ID and length of each accepted transaction in
  // acceptance order, from the AXI handshakes.
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_cnt
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_cnt_q[i] <= '0;
      end else begin
        id_cnt_q[i] <= id_cnt_q[i] + TxnW'(ar_push && (ar_id_i == IdW'(i)))
                       - TxnW'(r_done && (r_id_o == IdW'(i)));
      end
    end
    assign id_busy[i] = (id_cnt_q[i] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_wr_q <= '0;
      ord_rd_q <= '0;
      r_beat_q <= '0;
    end else begin
      if (ar_push) begin
        ord_wr_q <= (32'(ord_wr_q) == MaxTxn - 1) ? '0 : ord_wr_q + 1'b1;
      end
      if (r_done) begin
        ord_rd_q <= (32'(ord_rd_q) == MaxTxn - 1) ? '0 : ord_rd_q + 1'b1;
      end
      if (r_beat) begin
        r_beat_q <= r_last_o ? '0 : r_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_push) begin
      ord_id_q[ord_wr_q] <= ar_id_i;
      ord_len_q[ord_wr_q] <= ar_len_i;
    end
  end

  // R: valid held and payload stable until ready.
  a_r_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!r_hold_q || r_valid_o));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!r_hold_q || ({r_id_o, r_data_o, r_resp_o, r_last_o} ==
                   {r_id_prev_q, r_data_prev_q, r_resp_prev_q, r_last_prev_q})));
  a_r_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(r_valid_o)));
  // R beats belong to the oldest outstanding transaction, and last marks its final beat.
  a_r_has_txn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!r_valid_o || (txn_q != '0)));
  a_r_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!r_beat || (r_id_o == ord_id_q[ord_rd_q])));
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!r_beat || (r_last_o == (r_beat_q == ord_len_q[ord_rd_q]))));
  // At most MaxTxn transactions, and so at most MaxTxn distinct IDs, outstanding.
  a_txn_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(txn_q) <= MaxTxn));
  a_id_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(id_busy) <= MaxTxn));
  // The R FIFO never overflows: the issue credit reserved its entry.
  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rsp_valid_q || fifo_in_ready));
  // A refused TCM request is held unchanged.
  a_tcm_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!tcm_hold_q || (tcm_req_o.req && (tcm_req_o == tcm_req_prev_q) &&
                     (tcm_sel_o == tcm_sel_prev_q))));
  a_tcm_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!tcm_req_o.req || $onehot(tcm_sel_o)));
  // Every granted TCM read returns its data in the next cycle.
  a_tcm_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!(rsp_valid_q && (rsp_tgt_q != '0)) || ((rvalid_vec & rsp_tgt_q) != '0)));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): each beat size, every
  // transaction slot and as many IDs as slots outstanding at once, R backpressure.
  c_ar_size_byte :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (ar_push && (ar_size_i == 3'd0)));
  c_ar_size_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (ar_push && (ar_size_i == 3'd1)));
  c_ar_size_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (ar_push && (ar_size_i == 3'd2)));
  c_ar_size_dword :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (ar_push && (ar_size_i == 3'd3)));
  c_ar_txn_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (32'(txn_q) == MaxTxn));
  c_ar_ids_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ($countones(id_busy) == MaxTxn));
  c_r_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (r_valid_o && !r_ready_i));
`endif

endmodule
