// od_fetch_axi_fv: formal harness of the AXI line prefetch of the front end and its credits.
//
// od_fetch_axi in front of a real od_biu, in the configuration CfgSel selects (0 npu-control: four
// reads outstanding; 1 sensor-hub: two; one proof task each), with free data requests on the BIU's
// data side and a free AXI slave. The proof covers the assertions written in od_fetch_axi (held
// lines within Cfg.axi_max_reads, the lines ahead of F1 and the buffered lines among the held ones,
// room in the line buffer for every response, no restart while F2 waits, F2 taking only present
// data) and in od_biu (credit counters, discard counter, AXI stability); the slave's obligations
// are od_axi_slave_fv's. The front end's side is modelled as od_fetch drives it: F2 holds at most
// one line taken from the stream, waits for its data while it is not buffered, and is dropped by
// the registered redirect; F1 wants a line only while F2 does not wait; a line F1 takes may be
// dropped in its cycle (a predicted-taken branch in F2), which ends the stream. Assumed as in
// od_biu_fv: data requests enable a byte, the slave answers only what it accepted. Reset is
// asserted in the first cycle.
module od_fetch_axi_fv
  import od_pkg::*;
#(
  parameter int unsigned CfgSel = 0
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic                         flush_i,      // registered redirect
  input logic                         want_i,       // F1 has an AXI line and room
  input logic [31:3]                  line_i,
  input logic                         drop_i,       // F2 drops the line F1 takes now
  input logic                         nonseq_i,     // the next F1 pc is not sequential
  input logic                         priv_m_i,
  input od_biu_req_t                  data_req_i,
  input od_bus_pkg::od_axi_mst_resp_t axi_resp_i
);

  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;

  // Formal harness only: an initial value marks the first cycle, where reset is assumed.
  /* verilator lint_off PROCASSINIT */
  logic init_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (data_req_i.req) begin
      assume (data_req_i.be != '0);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Front end: F1 and F2 as od_fetch drives the prefetch
  // ------------------------------------------------------------------------------------------
  logic               f2_axi_q;  // F2 holds a line taken from the stream
  logic               f2_wait;
  logic               f2_consume;
  logic               f1_want;
  logic               f1_take;
  logic               f2_ready;
  logic               f2_present;
  logic               brk;
  od_tcm_req_t        pf_req;
  od_tcm_rsp_t        pf_rsp;
  logic               pf_flush;
  // The line data and the BIU's data side are checked by the units' own assertions only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FETCH_W-1:0] f2_data;
  logic               f2_err;
  od_tcm_rsp_t        data_rsp;
  logic               bus_err;
  logic [31:0]        bus_err_addr;
  logic               wr_pending;
  od_bus_pkg::od_axi_mst_req_t axi_req;
  /* verilator lint_on UNUSEDSIGNAL */

  assign f2_wait    = f2_axi_q && !flush_i && !f2_ready;
  assign f2_consume = f2_axi_q && !flush_i && f2_present;
  assign f1_want    = want_i && !f2_wait;
  // A dropped F1 line, a non-sequential next pc and the redirect end the stream.
  assign brk        = (f1_take && drop_i) || nonseq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f2_axi_q <= 1'b0;
    end else begin
      f2_axi_q <= (f2_wait && !f2_present) || (f1_take && !drop_i);
    end
  end

  od_fetch_axi #(
    .Cfg(Cfg)
  ) u_pf (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .break_i      (brk),
    .f1_want_i    (f1_want),
    .f1_line_i    (line_i),
    .f1_take_o    (f1_take),
    .f2_wait_i    (f2_wait),
    .f2_ready_o   (f2_ready),
    .f2_present_o (f2_present),
    .f2_data_o    (f2_data),
    .f2_err_o     (f2_err),
    .f2_consume_i (f2_consume),
    .biu_req_o    (pf_req),
    .biu_rsp_i    (pf_rsp),
    .biu_flush_o  (pf_flush)
  );


  // ------------------------------------------------------------------------------------------
  // Bus interface unit and a free AXI slave that answers only what it accepted
  // ------------------------------------------------------------------------------------------
  od_biu_req_t ifetch_req;

  assign ifetch_req = '{
          req: pf_req.req,
          we: pf_req.we,
          addr: pf_req.addr,
          wdata: pf_req.wdata,
          be: pf_req.be,
          priv_m: priv_m_i
      };

  od_biu #(
    .Cfg        (Cfg),
    .axi_req_t  (od_bus_pkg::od_axi_mst_req_t),
    .axi_resp_t (od_bus_pkg::od_axi_mst_resp_t),
    .req_t      (od_biu_req_t),
    .rsp_t      (od_tcm_rsp_t)
  ) u_biu (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ifetch_req_i   (ifetch_req),
    .ifetch_rsp_o   (pf_rsp),
    .ifetch_flush_i (pf_flush),
    .data_req_i     (data_req_i),
    .data_rsp_o     (data_rsp),
    .bus_err_o      (bus_err),
    .bus_err_addr_o (bus_err_addr),
    .wr_pending_o   (wr_pending),
    .axi_req_o      (axi_req),
    .axi_resp_i     (axi_resp_i)
  );

  od_axi_slave_fv u_slave (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .axi_req_i  (axi_req),
    .axi_resp_i (axi_resp_i)
  );

endmodule
