// od_trace: instruction trace unit (encoder, packer, trace port, trace buffer, registers).
//
// Input: the core's retirement interface (rvfi_i, two channels, channel 0 the older), taken
// into a register in od_trace_encoder: the unit loads the core's outputs with flops only and
// has no path back into the core, so it never stalls it. Output: encapsulated Efficient Trace
// for RISC-V packets as a byte stream in 64-bit words, to the trace port (trace_valid_o,
// trace_ready_i, trace_data_o, trace_bytes_o; TRACE_CTRL.SINK = 0) or to the trace buffer
// (SINK = 1, Cfg.trace_buf_entries words, read through the register port). The sink not
// selected sees no words. Latency: about 5 cycles from rvfi_i to a word, plus the wait for
// the next retirement (trace page, "Structure"). Handshakes: trace_valid_o/trace_ready_i
// (valid and data hold until ready); register port answered in the next cycle.
module od_trace
  import od_pkg::*;
  import od_trace_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  localparam int unsigned BufAw = od_clog2(Cfg.trace_buf_entries)
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  // retirement interface of the core
  input  od_rvfi_t    rvfi_i        [NUM_SLOTS],
  // breakpoint and watchpoint matches of the debug unit (one-cycle pulses)
  input  logic        start_i,
  input  logic        stop_i,
  // register port
  input  logic        reg_req_i,
  input  logic        reg_we_i,
  input  logic [7:0]  reg_addr_i,
  input  logic [31:0] reg_wdata_i,
  output logic        reg_rvalid_o,
  output logic [31:0] reg_rdata_o,
  output logic        reg_err_o,
  // trace port: 64-bit words, bytes in order from bit 0
  output logic        trace_valid_o,
  input  logic        trace_ready_i,
  output logic [63:0] trace_data_o,
  output logic [3:0]  trace_bytes_o
);

  if (Cfg.trace_buf_entries < 2) begin : gen_cfg_check
    $fatal(1, "od_trace: Cfg.trace_buf_entries must be at least 2");
  end

  od_trace_ctrl_t ctrl;
  logic           run;
  logic [31:0]    addr_lo;
  logic [31:0]    addr_hi;
  logic [15:0]    sync_period;
  logic           active;
  logic           lost;
  logic [31:0]    cycle_q;
  logic           qual_open;
  logic           desc_valid;
  logic           desc_ready;
  od_trace_desc_t desc;
  logic           word_valid;
  logic           word_ready;
  logic [63:0]    word_data;
  logic [3:0]     word_bytes;
  logic           buf_wr_ready;
  logic           buf_rd_req;
  logic           buf_rd_advance;
  logic [63:0]    buf_rd_data;
  logic           buf_wptr_we;
  logic           buf_rptr_we;
  logic [BufAw-1:0] buf_ptr_wdata;
  logic [BufAw-1:0] buf_wptr;
  logic [BufAw-1:0] buf_rptr;
  logic           buf_wrapped;
  logic           buf_full;

  // cycle counter for the timestamp of start and trap packets
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
    end
  end

  od_trace_regs #(
    .BufAw(BufAw)
  ) u_regs (
    .clk_i,
    .rst_ni,
    .reg_req_i,
    .reg_we_i,
    .reg_addr_i,
    .reg_wdata_i,
    .reg_rvalid_o,
    .reg_rdata_o,
    .reg_err_o,
    .start_i,
    .stop_i,
    .ctrl_o           (ctrl),
    .run_o            (run),
    .addr_lo_o        (addr_lo),
    .addr_hi_o        (addr_hi),
    .sync_period_o    (sync_period),
    .active_i         (active),
    .lost_i           (lost),
    .buf_rd_req_o     (buf_rd_req),
    .buf_rd_advance_o (buf_rd_advance),
    .buf_rd_data_i    (buf_rd_data),
    .buf_wptr_we_o    (buf_wptr_we),
    .buf_rptr_we_o    (buf_rptr_we),
    .buf_ptr_wdata_o  (buf_ptr_wdata),
    .buf_wptr_i       (buf_wptr),
    .buf_rptr_i       (buf_rptr),
    .buf_wrapped_i    (buf_wrapped),
    .buf_full_i       (buf_full)
  );

  od_trace_encoder u_encoder (
    .clk_i,
    .rst_ni,
    .rvfi_i,
    .run_i         (run),
    .ctrl_i        (ctrl),
    .addr_lo_i     (addr_lo),
    .addr_hi_i     (addr_hi),
    .sync_period_i (sync_period),
    .tstamp_i      (cycle_q),
    .lost_o        (lost),
    .active_o      (active),
    .qual_open_o   (qual_open),
    .desc_valid_o  (desc_valid),
    .desc_ready_i  (desc_ready),
    .desc_o        (desc)
  );

  // End of qualification (and disable): no qualified instruction waits for its packet
  // decision and no descriptor is left, so the last qualified instruction's address and its
  // ended support packet are in the packer, which drains its partial word after them to
  // either sink.
  od_trace_packer u_packer (
    .clk_i,
    .rst_ni,
    .desc_valid_i (desc_valid),
    .desc_ready_o (desc_ready),
    .desc_i       (desc),
    .flush_i      (!qual_open && !desc_valid),
    .out_valid_o  (word_valid),
    .out_ready_i  (word_ready),
    .out_data_o   (word_data),
    .out_bytes_o  (word_bytes)
  );

  // sink select: the trace port or the buffer
  assign trace_valid_o = word_valid && !ctrl.sink;
  assign trace_data_o = word_data;
  assign trace_bytes_o = word_bytes;
  assign word_ready = ctrl.sink ? buf_wr_ready : trace_ready_i;

  od_trace_buf #(
    .Entries(Cfg.trace_buf_entries)
  ) u_buf (
    .clk_i,
    .rst_ni,
    .stop_mode_i  (ctrl.bufmode),
    .wr_valid_i   (word_valid && ctrl.sink),
    .wr_ready_o   (buf_wr_ready),
    .wr_data_i    (word_data),
    .rd_req_i     (buf_rd_req),
    .rd_advance_i (buf_rd_advance),
    .rd_data_o    (buf_rd_data),
    .wptr_we_i    (buf_wptr_we),
    .rptr_we_i    (buf_rptr_we),
    .ptr_wdata_i  (buf_ptr_wdata),
    .wptr_o       (buf_wptr),
    .rptr_o       (buf_rptr),
    .wrapped_o    (buf_wrapped),
    .full_o       (buf_full)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // trace port: valid and data hold until ready (the sink stays selected)
  logic        port_wait_q;
  logic [63:0] port_data_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) port_wait_q <= 1'b0;
    else port_wait_q <= trace_valid_o && !trace_ready_i;
  end
  always_ff @(posedge clk_i) port_data_q <= trace_data_o;
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_wait_q || ctrl.sink ||
                   trace_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !port_wait_q || ctrl.sink ||
                   (trace_data_o == port_data_q));
`endif

endmodule
