// od_fetch_axi: sequential line prefetch of the front end through the bus interface unit.
//
// A stream is a run of sequential 64-bit lines read through the BIU's fetch port ahead of F1,
// with up to Depth = Cfg.axi_max_reads lines held (granted and not yet given to F2: in flight
// or in the line buffer). F1 takes the stream's head line (f1_take_o) when it was granted
// earlier (ahead_q != 0, from flops) or is granted in this cycle. An F1 line that is not the
// head of a valid stream restarts it: biu_flush_o drops every read in flight (the BIU counts
// them and discards their responses), the line buffer is emptied and the F1 line is requested
// in the same cycle. break_i (the next F1 pc is not the sequential line) ends the stream at
// the end of the cycle; flush_i (the registered redirect) ends it in its own cycle. Lines
// ahead of F1 are read only outside device regions, so a device is read only for the line
// that F1 fetches.
// F2: responses return in order (one AXI ID). The F2 line's data is the buffer's oldest line,
// or, with the buffer empty, the BIU response of this cycle (bypass); f2_ready_o (a flop) says
// it is in the buffer at the start of the cycle. A response that F2 does not take is buffered.
// Restarts happen only while F2 waits for no AXI line, so every read in flight then is stale.
// Latency: a line granted in cycle c is in F2 at the earliest in c + 2 + AXI read latency.
module od_fetch_axi
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter type tcm_req_t = od_tcm_req_t,
  parameter type tcm_rsp_t = od_tcm_rsp_t,
  localparam int unsigned LineOffW = $clog2(FETCH_BYTES),
  localparam int unsigned Depth = Cfg.axi_max_reads,
  localparam int unsigned CntW = $clog2(Depth + 1)
) (
  input  logic               clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // stream control: the registered redirect, and the end of the stream after this cycle
  input  logic               flush_i,
  input  logic               break_i,
  // F1: the line F1 would take this cycle (an AXI line, F1 free to advance) and the take
  input  logic               f1_want_i,
  input  logic [31:LineOffW] f1_line_i,
  output logic               f1_take_o,
  // F2: the F2 line is an AXI line waiting for its data; its data and the consumption
  input  logic               f2_wait_i,
  output logic               f2_ready_o,
  output logic               f2_present_o,
  output logic [FETCH_W-1:0] f2_data_o,
  output logic               f2_err_o,
  input  logic               f2_consume_i,
  // bus interface unit, instruction side (gnt in the request cycle, in-order responses)
  output tcm_req_t           biu_req_o,
  input  tcm_rsp_t           biu_rsp_i,
  output logic               biu_flush_o
);

  typedef struct packed {
    logic               err;
    logic [FETCH_W-1:0] data;
  } line_t;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------
  logic               stream_q;   // head_q and next_q describe the current stream
  logic               stream_d;
  logic [31:LineOffW] head_q;     // the line F1 takes next
  logic [31:LineOffW] head_d;
  logic [31:LineOffW] next_q;     // the next line to request
  logic [31:LineOffW] next_d;
  logic [CntW-1:0]    ahead_q;    // granted lines F1 has not taken
  logic [CntW-1:0]    ahead_d;
  logic [CntW-1:0]    held_q;     // granted lines not yet given to F2
  logic [CntW-1:0]    held_d;
  logic               stream_ok;  // the stream is valid in this cycle
  logic               restart;
  logic               dev_next;
  logic               req;
  logic [31:LineOffW] req_line;
  logic               gnt;
  logic               deliver;    // F2 takes its line's data this cycle
  logic               bypass;     // ... from the BIU response of this cycle
  logic               buf_push;
  logic               buf_pop;
  logic               buf_in_ready;
  logic               buf_valid;
  line_t              buf_in;
  line_t              buf_out;
  logic [CntW-1:0]    buf_usage;

  // ------------------------------------------------------------------------------------------
  // Requests
  // ------------------------------------------------------------------------------------------
  assign stream_ok = stream_q && !flush_i;
  assign restart   = f1_want_i && !(stream_ok && (head_q == f1_line_i));
  assign dev_next  = od_axi_device(next_q[31:29]);

  // On a restart the F1 line is requested; otherwise the next line of the stream while fewer
  // than Depth lines are held, in a device region only when F1 wants it now.
  always_comb begin
    if (restart) begin
      req      = 1'b1;
      req_line = f1_line_i;
    end else begin
      req      = stream_ok && (held_q != CntW'(Depth)) &&
                 (!dev_next || (f1_want_i && (ahead_q == '0)));
      req_line = next_q;
    end
  end

  assign gnt = req && biu_rsp_i.gnt;

  always_comb begin
    biu_req_o       = '0;
    biu_req_o.req   = req;
    biu_req_o.we    = 1'b0;
    biu_req_o.addr  = {req_line, {LineOffW{1'b0}}};
    biu_req_o.wdata = '0;
    biu_req_o.be    = '1;
  end

  // The BIU drops the responses of every read in flight at a redirect and at a restart.
  assign biu_flush_o = flush_i || restart;

  // F1 takes a line granted earlier, or the line granted now (on a restart, or with none
  // ahead, the request is for the head line itself).
  assign f1_take_o = f1_want_i && ((!restart && (ahead_q != '0)) || gnt);

  // ------------------------------------------------------------------------------------------
  // Stream state
  // ------------------------------------------------------------------------------------------
  // The line addresses plus one are formed from the F1 address and the stream registers in
  // parallel with the restart compare and the grant, which only select (no compare or grant
  // in front of an incrementer).
  logic [31:LineOffW] line_inc;
  logic [31:LineOffW] head_inc;
  logic [31:LineOffW] next_inc;
  assign line_inc = f1_line_i + 1'b1;
  assign head_inc = head_q + 1'b1;
  assign next_inc = next_q + 1'b1;

  always_comb begin
    stream_d = stream_ok;
    head_d   = head_q;
    next_d   = next_q;
    ahead_d  = ahead_q;
    // A line F1 took before the stream ended is still given to F2, so held_q follows the
    // grants and deliveries until a restart or a flush drops the rest.
    held_d   = flush_i ? '0 : (held_q + CntW'(gnt) - CntW'(deliver));
    if (restart) begin
      stream_d = 1'b1;
      head_d   = f1_take_o ? line_inc : f1_line_i;
      next_d   = gnt ? line_inc : f1_line_i;
      ahead_d  = '0;
      held_d   = CntW'(gnt);
    end else if (stream_ok) begin
      head_d  = f1_take_o ? head_inc : head_q;
      next_d  = gnt ? next_inc : next_q;
      ahead_d = ahead_q + CntW'(gnt) - CntW'(f1_take_o);
    end
    if (break_i) begin
      stream_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      ahead_q  <= '0;
      held_q   <= '0;
    end else begin
      stream_q <= stream_d;
      ahead_q  <= ahead_d;
      held_q   <= held_d;
    end
  end

  // The line addresses are loaded by the restart that starts every stream.
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    next_q <= next_d;
  end

  // ------------------------------------------------------------------------------------------
  // Responses: bypass to a waiting F2, else the line buffer
  // ------------------------------------------------------------------------------------------
  assign bypass   = f2_wait_i && !buf_valid && biu_rsp_i.rvalid;
  assign buf_pop  = f2_consume_i && buf_valid;
  assign deliver  = f2_consume_i;
  assign buf_push = biu_rsp_i.rvalid && !bypass;
  assign buf_in   = '{err: biu_rsp_i.err, data: biu_rsp_i.rdata};

  od_fifo #(
    .Depth(Depth),
    .dtype(line_t)
  ) u_line_buf (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i || restart),
    .in_valid_i  (buf_push),
    .in_ready_o  (buf_in_ready),
    .in_data_i   (buf_in),
    .out_valid_o (buf_valid),
    .out_ready_i (buf_pop),
    .out_data_o  (buf_out),
    .usage_o     (buf_usage)
  );

  assign f2_ready_o   = buf_valid;
  assign f2_present_o = buf_valid || biu_rsp_i.rvalid;
  assign f2_data_o    = buf_valid ? buf_out.data : biu_rsp_i.rdata;
  assign f2_err_o     = buf_valid ? buf_out.err : biu_rsp_i.err;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------
  if (Depth < 1) begin : gen_cfg_check
    $fatal(1, "od_fetch_axi: Cfg.axi_max_reads must be at least 1");
  end

`ifdef OD_ASSERT_ON
  // Credits: never more than Depth lines held, the buffer holds only held lines, and the lines
  // ahead of F1 are held ones.
  a_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(held_q) <= Depth));
  a_ahead_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!stream_q || (ahead_q <= held_q)));
  a_buf_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!stream_q || (buf_usage <= held_q)));
  // A response always has room: the buffer is never full when one must be buffered.
  a_buf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!buf_push || buf_in_ready));
  // No restart while F2 waits for a line.
  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(restart && f2_wait_i)));
  // A line F2 waits for is held (granted, not yet given to F2).
  a_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!f2_wait_i || (held_q != '0)));
  // F2 consumes only data that is present.
  a_consume_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!f2_consume_i || f2_present_o));
`endif

endmodule
