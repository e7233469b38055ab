// od_trace_regs: control and status registers of the trace unit, and its qualification.
//
// Register port: one access a cycle (reg_req_i with reg_we_i, reg_addr_i, reg_wdata_i),
// answered in the next cycle on reg_rvalid_o with reg_rdata_o and reg_err_o (unmapped or
// unaligned offset). The map is that of the trace page, "Registers". TBUF_DATA_LO and
// TBUF_DATA_HI read the buffer word at the read pointer (the RAM read is issued with the
// request, its data returned in the next cycle); a TBUF_DATA_HI read advances the read
// pointer. run_o: EN, and after a start_i pulse when START_BP is set, until a stop_i pulse
// when STOP_BP is set. All outputs are registers except the buffer read request.
module od_trace_regs #(
  parameter int unsigned BufAw = 9
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  // register port
  input  logic                     reg_req_i,
  input  logic                     reg_we_i,
  input  logic [7:0]               reg_addr_i,
  input  logic [31:0]              reg_wdata_i,
  output logic                     reg_rvalid_o,
  output logic [31:0]              reg_rdata_o,
  output logic                     reg_err_o,
  // breakpoint and watchpoint matches (one-cycle pulses)
  input  logic                     start_i,
  input  logic                     stop_i,
  // control outputs
  output od_trace_pkg::od_trace_ctrl_t ctrl_o,
  output logic                     run_o,
  output logic [31:0]              addr_lo_o,
  output logic [31:0]              addr_hi_o,
  output logic [15:0]              sync_period_o,
  // status inputs
  input  logic                     active_i,
  input  logic                     lost_i,
  // trace buffer
  output logic                     buf_rd_req_o,
  output logic                     buf_rd_advance_o,
  input  logic [63:0]              buf_rd_data_i,
  output logic                     buf_wptr_we_o,
  output logic                     buf_rptr_we_o,
  output logic [BufAw-1:0]         buf_ptr_wdata_o,
  input  logic [BufAw-1:0]         buf_wptr_i,
  input  logic [BufAw-1:0]         buf_rptr_i,
  input  logic                     buf_wrapped_i,
  input  logic                     buf_full_i
);
  import od_trace_pkg::*;

  od_trace_ctrl_t ctrl_q;
  logic           run_q;
  logic           overflow_q;
  logic [31:0]    lost_cnt_q;
  logic [31:0]    addr_lo_q;
  logic [31:0]    addr_hi_q;
  logic [15:0]    sync_q;
  logic           rvalid_q;
  logic           err_q;
  logic [31:0]    rdata_q;
  logic           data_rd_q;      // a buffer word is returned this cycle
  logic           data_hi_q;      // ... its upper half
  logic           wr;
  logic           rd;
  logic           mapped;
  logic [31:0]    rdata_d;

  assign wr = reg_req_i && reg_we_i;
  assign rd = reg_req_i && !reg_we_i;

  always_comb begin : decode
    mapped = (reg_addr_i[1:0] == 2'b00) && (reg_addr_i <= TR_REG_DATA_HI);
    rdata_d = '0;
    unique case (reg_addr_i)
      TR_REG_CTRL: rdata_d = {22'b0, ctrl_q.priv_m, ctrl_q.priv_u, 1'b0, ctrl_q.filt_addr,
                              ctrl_q.stop_bp, ctrl_q.start_bp, ctrl_q.ts, ctrl_q.bufmode,
                              ctrl_q.sink, ctrl_q.en};
      TR_REG_STATUS: rdata_d = {28'b0, buf_full_i, buf_wrapped_i, overflow_q, active_i};
      TR_REG_SYNC: rdata_d = {16'b0, sync_q};
      TR_REG_ADDR_LO: rdata_d = addr_lo_q;
      TR_REG_ADDR_HI: rdata_d = addr_hi_q;
      TR_REG_LOST: rdata_d = lost_cnt_q;
      TR_REG_WPTR: rdata_d = 32'(buf_wptr_i);
      TR_REG_RPTR: rdata_d = 32'(buf_rptr_i);
      default: rdata_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      run_q <= 1'b0;
      overflow_q <= 1'b0;
      lost_cnt_q <= '0;
      addr_lo_q <= '0;
      addr_hi_q <= '0;
      sync_q <= '0;
      rvalid_q <= 1'b0;
      err_q <= 1'b0;
      rdata_q <= '0;
      data_rd_q <= 1'b0;
      data_hi_q <= 1'b0;
    end else begin
      rvalid_q <= reg_req_i;
      err_q <= reg_req_i && (!mapped || (wr && (reg_addr_i inside {TR_REG_LOST, TR_REG_DATA_LO,
                                                                   TR_REG_DATA_HI})));
      rdata_q <= rd ? rdata_d : '0;
      data_rd_q <= rd && mapped && (reg_addr_i inside {TR_REG_DATA_LO, TR_REG_DATA_HI});
      data_hi_q <= reg_addr_i == TR_REG_DATA_HI;
      if (wr && mapped) begin
        unique case (reg_addr_i)
          TR_REG_CTRL: begin
            ctrl_q.en <= reg_wdata_i[0];
            ctrl_q.sink <= reg_wdata_i[1];
            ctrl_q.bufmode <= reg_wdata_i[2];
            ctrl_q.ts <= reg_wdata_i[3];
            ctrl_q.start_bp <= reg_wdata_i[4];
            ctrl_q.stop_bp <= reg_wdata_i[5];
            ctrl_q.filt_addr <= reg_wdata_i[6];
            ctrl_q.priv_u <= reg_wdata_i[8];
            ctrl_q.priv_m <= reg_wdata_i[9];
          end
          TR_REG_SYNC: sync_q <= reg_wdata_i[15:0];
          TR_REG_ADDR_LO: addr_lo_q <= reg_wdata_i;
          TR_REG_ADDR_HI: addr_hi_q <= reg_wdata_i;
          default: ;
        endcase
      end
      // run state: EN starts it unless START_BP waits for a match
      if (!ctrl_q.en) begin
        run_q <= wr && (reg_addr_i == TR_REG_CTRL) && reg_wdata_i[0] && !reg_wdata_i[4];
      end else if (ctrl_q.stop_bp && stop_i) begin
        run_q <= 1'b0;
      end else if (ctrl_q.start_bp && start_i) begin
        run_q <= 1'b1;
      end
      if (wr && (reg_addr_i == TR_REG_CTRL) && !reg_wdata_i[0]) run_q <= 1'b0;
      // overflow: sticky, write 1 clears; counter saturates
      if (lost_i) begin
        overflow_q <= 1'b1;
      end else if (wr && (reg_addr_i == TR_REG_STATUS) && reg_wdata_i[1]) begin
        overflow_q <= 1'b0;
      end
      if (lost_i && (lost_cnt_q != 32'hFFFF_FFFF)) lost_cnt_q <= lost_cnt_q + 32'd1;
    end
  end

  assign buf_rd_req_o = rd && (reg_addr_i inside {TR_REG_DATA_LO, TR_REG_DATA_HI});
  assign buf_rd_advance_o = (reg_addr_i == TR_REG_DATA_HI);
  assign buf_wptr_we_o = wr && (reg_addr_i == TR_REG_WPTR);
  assign buf_rptr_we_o = wr && (reg_addr_i == TR_REG_RPTR);
  assign buf_ptr_wdata_o = reg_wdata_i[BufAw-1:0];

  assign reg_rvalid_o = rvalid_q;
  assign reg_err_o = err_q;
  assign reg_rdata_o = data_rd_q ? (data_hi_q ? buf_rd_data_i[63:32] : buf_rd_data_i[31:0])
                                 : rdata_q;
  assign ctrl_o = ctrl_q;
  assign run_o = run_q;
  assign addr_lo_o = addr_lo_q;
  assign addr_hi_o = addr_hi_q;
  assign sync_period_o = sync_q;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  // every request is answered in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i |=> reg_rvalid_o);
  // tracing runs only while enabled
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q || ctrl_q.en);
`endif

endmodule
