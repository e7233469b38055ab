// od_trace_buf: on-chip trace buffer of Entries 64-bit words in od_ram_1p.
//
// Write side: a word is written in a cycle with wr_valid_i and wr_ready_o. Circular mode
// (stop_mode_i = 0): always ready, the write pointer wraps and sets wrapped_o. Stop-when-full
// (stop_mode_i = 1): not ready while Entries words are unread (full_o). Read side: rd_req_i
// reads the word at the read pointer (data on rd_data_o in the next cycle); rd_advance_i
// with it moves the read pointer on by one, wrapping, which frees the word in stop-when-full
// mode. A read takes the RAM's only port: wr_ready_o is low in that cycle. The pointers are
// set through the register port (wptr_we_i clears wrapped_o). Latency: 1 cycle for a read.
module od_trace_buf #(
  parameter int unsigned Entries = 512,
  localparam int unsigned AW = (Entries > 1) ? $clog2(Entries) : 1
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          stop_mode_i,
  // write side (packer)
  input  logic          wr_valid_i,
  output logic          wr_ready_o,
  input  logic [63:0]   wr_data_i,
  // read side (register port)
  input  logic          rd_req_i,
  input  logic          rd_advance_i,
  output logic [63:0]   rd_data_o,
  // pointers and state
  input  logic          wptr_we_i,
  input  logic          rptr_we_i,
  input  logic [AW-1:0] ptr_wdata_i,
  output logic [AW-1:0] wptr_o,
  output logic [AW-1:0] rptr_o,
  output logic          wrapped_o,
  output logic          full_o
);

  if ((Entries < 2) || ((Entries & (Entries - 1)) != 0)) begin : gen_entries_check
    $fatal(1, "od_trace_buf: Entries must be a power of two of at least 2");
  end

  logic [AW:0] wptr_q;  // one extra bit: full when the pointers differ in it only
  logic [AW:0] rptr_q;
  logic        wrapped_q;
  logic        wr;
  logic        full;
  // check bits are not used by the trace buffer (written 0, read ignored)
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0]  rcheck_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign full = (wptr_q[AW] != rptr_q[AW]) && (wptr_q[AW-1:0] == rptr_q[AW-1:0]);
  assign wr_ready_o = !rd_req_i && !(stop_mode_i && full);
  assign wr = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      wrapped_q <= 1'b0;
    end else begin
      if (wptr_we_i) begin
        wptr_q <= {rptr_q[AW], ptr_wdata_i};
        wrapped_q <= 1'b0;
      end else if (wr) begin
        wptr_q <= wptr_q + 1'b1;
        if (wptr_q[AW-1:0] == AW'(Entries - 1)) wrapped_q <= 1'b1;
      end
      if (rptr_we_i) begin
        rptr_q <= {wptr_q[AW], ptr_wdata_i};
      end else if (rd_req_i && rd_advance_i) begin
        rptr_q <= rptr_q + 1'b1;
      end
    end
  end

  od_ram_1p #(
    .Depth  (Entries),
    .Width  (64),
    .Lanes  (2),
    .CheckW (1)
  ) u_ram (
    .clk_i,
    .rst_ni,
    .req_i     (wr || rd_req_i),
    .we_i      (wr),
    .addr_i    (wr ? wptr_q[AW-1:0] : rptr_q[AW-1:0]),
    .lane_we_i (2'b11),
    .wdata_i   (wr_data_i),
    .wcheck_i  (2'b00),
    .rdata_o   (rd_data_o),
    .rcheck_o  (rcheck_unused)
  );

  assign wptr_o = wptr_q[AW-1:0];
  assign rptr_o = rptr_q[AW-1:0];
  assign wrapped_o = wrapped_q;
  assign full_o = full;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // no write into a full buffer in stop-when-full mode
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr && stop_mode_i && full));
  // a read and a write never share the port
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr && rd_req_i));
`endif

endmodule
