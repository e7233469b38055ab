// od_axi_slave_wr: write engine of the AXI4 slave, from the AW and W channels to B.
//
// AW and W are registered (od_spill_reg each); AW is accepted while fewer than
// Cfg.slv_max_ids write transactions are outstanding (from the AW handshake to the B
// handshake), and W beats may arrive before their AW. Bursts are processed in acceptance
// order: each cycle the burst registers pair the next W beat with its address and issue one
// TCM write to the TCM that holds the burst's 4 KB page, with the write strobes limited to
// the beat's byte lanes; a refused request is held (the TCM's gnt is combinational). A beat
// outside the three TCMs, and every beat of a burst od_axi_burst_check refuses (every burst
// the protocol forbids), is consumed without a TCM request.
// B is pushed into the B FIFO in the cycle the last beat is granted, so every beat is written
// before B is offered; it is SLVERR for such a burst. Latency: AW and first W beat
// handshake to the first TCM write two cycles, then one beat per cycle; last beat granted to
// B valid one cycle. Handshakes: AXI4 valid/ready on AW, W and B; B comes from the FIFO.
module od_axi_slave_wr
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter int unsigned IdW = AXI_SLV_ID_W,
  parameter type tcm_req_t = od_tcm_req_t,
  localparam int unsigned NumTcm = 3
) (
  input  logic                  clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // AXI write address channel (the fields the slave uses)
  input  logic                  aw_valid_i,
  output logic                  aw_ready_o,
  input  logic [     IdW-1:0]   aw_id_i,
  input  logic [        31:0]   aw_addr_i,
  input  logic [         7:0]   aw_len_i,
  input  logic [         2:0]   aw_size_i,
  input  logic [         1:0]   aw_burst_i,
  // AXI write data channel
  input  logic                  w_valid_i,
  output logic                  w_ready_o,
  input  logic [   FETCH_W-1:0] w_data_i,
  input  logic [AXI_STRB_W-1:0] w_strb_i,
  input  logic                  w_last_i,
  // AXI write response channel
  output logic                  b_valid_o,
  input  logic                  b_ready_i,
  output logic [     IdW-1:0]   b_id_o,
  output logic [         1:0]   b_resp_o,
  // TCM request of the current beat: tcm_sel_o selects ITCM, X DTCM, Y DTCM (one-hot);
  // tcm_gnt_i tells that the selected TCM slave port granted it this cycle
  output tcm_req_t              tcm_req_o,
  output logic [  NumTcm-1:0]   tcm_sel_o,
  input  logic                  tcm_gnt_i
);

  localparam int unsigned MaxTxn = Cfg.slv_max_ids;
  localparam int unsigned TxnW = od_clog2(MaxTxn + 1);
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
    logic [FETCH_W-1:0]    data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_entry_t;

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [1:0]     resp;
  } b_entry_t;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  if (MaxTxn < 1) begin : gen_max_txn_check
    $fatal(1, "od_axi_slave_wr: Cfg.slv_max_ids must be at least 1");
  end
  if ((Cfg.itcm_bytes < 4096) || (Cfg.xdtcm_bytes < 4096) || (Cfg.ydtcm_bytes < 4096))
  begin : gen_page_check
    $fatal(1, "od_axi_slave_wr: each TCM must hold whole 4 KB pages");
  end

  // Target of a 4 KB page: a burst stays in one page, and each TCM holds whole pages, so
  // every beat of a burst has the target of its first beat.
  function automatic logic [NumTcm-1:0] tcm_decode(input logic [31:0] addr);
    tcm_decode[0] = od_in_region(addr, Cfg.itcm_base, Cfg.itcm_bytes);
    tcm_decode[1] = od_in_region(addr, Cfg.xdtcm_base, Cfg.xdtcm_bytes);
    tcm_decode[2] = od_in_region(addr, Cfg.ydtcm_base, Cfg.ydtcm_bytes);
  endfunction

  // ------------------------------------------------------------------------------------------
  // AW and W registers and outstanding-transaction count
  // ------------------------------------------------------------------------------------------
  ax_t             aw_in;
  ax_t             aw_out;
  logic            aw_room;
  logic            aw_spill_ready;
  logic            aw_out_valid;
  logic            aw_pop;
  logic            aw_push;
  w_entry_t        w_in;
  w_entry_t        w_out;
  logic            w_out_valid;
  logic            w_pop;
  logic            b_done;
  logic [TxnW-1:0] txn_q;
  logic [TxnW-1:0] txn_d;

  assign aw_in.id = aw_id_i;
  assign aw_in.addr = aw_addr_i;
  assign aw_in.len = aw_len_i;
  assign aw_in.size = aw_size_i;
  assign aw_in.burst = aw_burst_i;

  assign aw_room = (32'(txn_q) < MaxTxn);
  assign aw_ready_o = aw_spill_ready && aw_room;
  assign aw_push = aw_valid_i && aw_ready_o;

  od_spill_reg #(
    .dtype(ax_t)
  ) u_aw_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (aw_valid_i && aw_room),
    .in_ready_o  (aw_spill_ready),
    .in_data_i   (aw_in),
    .out_valid_o (aw_out_valid),
    .out_ready_i (aw_pop),
    .out_data_o  (aw_out)
  );

  assign w_in.data = w_data_i;
  assign w_in.strb = w_strb_i;
  assign w_in.last = w_last_i;

  od_spill_reg #(
    .dtype(w_entry_t)
  ) u_w_reg (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (w_valid_i),
    .in_ready_o  (w_ready_o),
    .in_data_i   (w_in),
    .out_valid_o (w_out_valid),
    .out_ready_i (w_pop),
    .out_data_o  (w_out)
  );

  assign b_done = b_valid_o && b_ready_i;

  always_comb begin
    txn_d = txn_q;
    if (aw_push && !b_done) begin
      txn_d = txn_q + 1'b1;
    end else if (b_done && !aw_push) begin
      txn_d = txn_q - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Burst registers: one beat per cycle
  // ------------------------------------------------------------------------------------------
  logic                  busy_q;
  logic                  busy_d;
  ax_t                   burst_q;
  logic [           7:0] left_q;  // beats left after the current one
  logic                  last_q;  // left_q == 0, as a register: no compare before the TCM request
  logic [    NumTcm-1:0] tgt_q;   // target TCM, zero outside the three TCMs
  logic                  refuse;  // a burst the protocol forbids
  logic [          31:0] next_addr;
  logic [AXI_STRB_W-1:0] lanes;
  logic                  beat_valid;
  logic                  beat_in_range;
  logic                  beat_done;
  logic                  beat_last;
  logic                  burst_end;
  logic                  b_fifo_ready;
  b_entry_t              b_in;
  b_entry_t              b_out;
  logic [$clog2(MaxTxn + 1)-1:0] unused_b_usage;
  logic                  unused_w_last;

  // The last beat waits for room in the B FIFO so that its response is never dropped; the
  // FIFO holds one entry per outstanding transaction, so this wait does not happen in use.
  assign beat_valid = busy_q && w_out_valid && (!beat_last || b_fifo_ready);
  assign beat_in_range = (tgt_q != '0);
  assign beat_done = beat_valid && (!beat_in_range || tcm_gnt_i);
  assign beat_last = last_q;
  assign burst_end = beat_done && beat_last;
  assign aw_pop = aw_out_valid && (!busy_q || burst_end);
  assign w_pop = beat_done;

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
    if (aw_pop) begin
      busy_d = 1'b1;
    end else if (burst_end) begin
      busy_d = 1'b0;
    end
  end

  always_comb begin
    tcm_req_o = '0;
    tcm_req_o.req = beat_valid && beat_in_range;
    tcm_req_o.we = 1'b1;
    tcm_req_o.addr = {burst_q.addr[31:3], 3'b000};
    tcm_req_o.wdata = w_out.data;
    tcm_req_o.be = w_out.strb & lanes;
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
    .addr_i   (aw_out.addr[11:0]),
    .len_i    (aw_out.len),
    .size_i   (aw_out.size),
    .burst_i  (aw_out.burst),
    .refuse_o (refuse)
  );

  // Datapath: loaded with a new burst, or stepped to the next beat.
  always_ff @(posedge clk_i) begin
    if (aw_pop) begin
      burst_q <= aw_out;
      left_q <= aw_out.len;
      last_q <= (aw_out.len == 8'd0);
      tgt_q <= refuse ? '0 : tcm_decode(aw_out.addr);
    end else if (beat_done) begin
      burst_q.addr <= next_addr;
      left_q <= left_q - 1'b1;
      last_q <= (left_q == 8'd1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write response
  // ------------------------------------------------------------------------------------------
  assign b_in.id = burst_q.id;
  assign b_in.resp = beat_in_range ? RespOkay : RespSlvErr;

  od_fifo #(
    .Depth (MaxTxn),
    .dtype (b_entry_t)
  ) u_b_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (burst_end),
    .in_ready_o  (b_fifo_ready),
    .in_data_i   (b_in),
    .out_valid_o (b_valid_o),
    .out_ready_i (b_ready_i),
    .out_data_o  (b_out),
    .usage_o     (unused_b_usage)
  );

  assign b_id_o = b_out.id;
  assign b_resp_o = b_out.resp;

  // WLAST is checked against the beat count by an assertion; the count decides.
  assign unused_w_last = w_out.last;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  localparam int unsigned NumIds = 2 ** IdW;
  localparam int unsigned SlotW = od_clog2(MaxTxn);

  logic               b_hold_q;
  logic [   IdW-1:0]  b_id_prev_q;
  logic [      1:0]   b_resp_prev_q;
  logic               tcm_hold_q;
  tcm_req_t           tcm_req_prev_q;
  logic [NumTcm-1:0]  tcm_sel_prev_q;
  logic [  TxnW-1:0]  id_cnt_q      [NumIds];
  logic [NumIds-1:0]  id_busy;
  logic [   IdW-1:0]  ord_id_q      [MaxTxn];
  logic [ SlotW-1:0]  ord_wr_q;
  logic [ SlotW-1:0]  ord_rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_hold_q <= 1'b0;
      tcm_hold_q <= 1'b0;
    end else begin
      b_hold_q <= b_valid_o && !b_ready_i;
      tcm_hold_q <= tcm_req_o.req && !tcm_gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    b_id_prev_q <= b_id_o;
    b_resp_prev_q <= b_resp_o;
    tcm_req_prev_q <= tcm_req_o;
    tcm_sel_prev_q <= tcm_sel_o;
  end

  // Outstanding transactions per ID, and the ID of each accepted transaction in acceptance
  // order, from the AXI handshakes.
  for (genvar i = 0; i < NumIds; i++) begin : gen_id_cnt
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_cnt_q[i] <= '0;
      end else begin
        id_cnt_q[i] <= id_cnt_q[i] + TxnW'(aw_push && (aw_id_i == IdW'(i)))
                       - TxnW'(b_done && (b_id_o == IdW'(i)));
      end
    end
    assign id_busy[i] = (id_cnt_q[i] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_wr_q <= '0;
      ord_rd_q <= '0;
    end else begin
      if (aw_push) begin
        ord_wr_q <= (32'(ord_wr_q) == MaxTxn - 1) ? '0 : ord_wr_q + 1'b1;
      end
      if (b_done) begin
        ord_rd_q <= (32'(ord_rd_q) == MaxTxn - 1) ? '0 : ord_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_push) begin
      ord_id_q[ord_wr_q] <= aw_id_i;
    end
  end

  // B: valid held and payload stable until ready.
  a_b_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_hold_q || b_valid_o));
  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!b_hold_q || ({b_id_o, b_resp_o} == {b_id_prev_q, b_resp_prev_q})));
  a_b_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(b_valid_o)));
  // One B per accepted AW, in acceptance order.
  a_b_has_txn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!b_valid_o || (txn_q != '0)));
  a_b_id_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!b_done || (b_id_o == ord_id_q[ord_rd_q])));
  // At most MaxTxn transactions, and so at most MaxTxn distinct IDs, outstanding.
  a_txn_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(txn_q) <= MaxTxn));
  a_id_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($countones(id_busy) <= MaxTxn));
  // The B FIFO never overflows.
  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!burst_end || b_fifo_ready));
  // The master's WLAST marks the beat the slave counts as the last of the burst.
  a_w_last_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!beat_done || (w_out.last == beat_last)));
  // A refused TCM request is held unchanged.
  a_tcm_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!tcm_hold_q || (tcm_req_o.req && (tcm_req_o == tcm_req_prev_q) &&
                     (tcm_sel_o == tcm_sel_prev_q))));
  a_tcm_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!tcm_req_o.req || $onehot(tcm_sel_o)));
  // Cover points of the test plan (doc/test_plan.rst, make coverage): each beat size, every
  // transaction slot and as many IDs as slots outstanding at once, B backpressure.
  c_aw_size_byte :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (aw_push && (aw_size_i == 3'd0)));
  c_aw_size_half :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (aw_push && (aw_size_i == 3'd1)));
  c_aw_size_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (aw_push && (aw_size_i == 3'd2)));
  c_aw_size_dword :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (aw_push && (aw_size_i == 3'd3)));
  c_aw_txn_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (32'(txn_q) == MaxTxn));
  c_aw_ids_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ($countones(id_busy) == MaxTxn));
  c_b_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (b_valid_o && !b_ready_i));
`endif

endmodule
