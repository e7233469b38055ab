// od_tcm: tightly coupled memory of Bytes bytes at Base with a core port and a slave port.
//
// Cfg.tcm_banks banks of 64-bit words, interleaved on address bit 3: bank b word w holds the
// TCM's 64-bit word w * banks + b. Each bank is one od_ram_1p (gen_bank[b].u_ram).
// Ports (od_tcm_req_t / od_tcm_rsp_t): rvalid and rdata follow one cycle after a granted
// read; an in-range write returns no rvalid; a request outside [Base, Base + Bytes) is
// granted at once, changes nothing and returns rvalid = 1, err = 1, rdata = 0 a cycle later.
// Arbitration per bank, from flops only: core_claim_i[b] (from the core's flops, a superset
// of the banks the core requests) keeps the slave off bank b; core_refuse_o[b] (a flop)
// marks the slave's forced slot on b, set after Cfg.slv_starve_limit consecutive refused
// slave cycles. The slave is granted b when it requests b and the core does not claim it or
// the cycle is a forced slot; the slave's grant never depends on core_req_i. The core is
// granted every request except one to a bank in its forced slot, which the core does not
// make: the core never needs the combinational gnt (kept for a requester that holds on it).
// Both ports are granted in the same cycle when they use different banks.
module od_tcm
  import od_pkg::*;
#(
  parameter od_cfg_t Cfg = OD_CFG_NPU_CONTROL,
  parameter logic [31:0] Base = ITCM_BASE,
  parameter int unsigned Bytes = 64 * 1024,
  parameter type req_t = od_tcm_req_t,
  parameter type rsp_t = od_tcm_rsp_t,
  // 1: the core reads core_refuse_o and never requests a refused bank (asserted); 0: the core
  // may request it and holds its request while gnt is 0
  parameter bit CoreHonoursRefuse = 1'b1
) (
  input  logic clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // core port (priority): request, response, banks the core may request this cycle (from
  // its flops) and banks refused to the core this cycle (from a flop)
  input  req_t                      core_req_i,
  output rsp_t                      core_rsp_o,
  input  logic [Cfg.tcm_banks-1:0] core_claim_i,
  output logic [Cfg.tcm_banks-1:0] core_refuse_o,
  // slave port (AXI slave), granted at the latest after the starvation limit
  input  req_t slv_req_i,
  output rsp_t slv_rsp_o
);

  localparam int unsigned Banks = Cfg.tcm_banks;
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0;
  localparam int unsigned BankSelW = od_clog2(Banks);
  localparam int unsigned BankWords = od_bank_words(Bytes, Banks);
  localparam int unsigned WordAW = od_clog2(BankWords);
  localparam int unsigned WordLsb = 3 + BankBits;
  localparam int unsigned StarveLimit = Cfg.slv_starve_limit;
  localparam int unsigned StarveW = od_clog2(StarveLimit + 1);
  localparam logic [StarveW-1:0] StarveMax = StarveW'(StarveLimit);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------
  if ((Bytes == 0) || ((Bytes & (Bytes - 1)) != 0)) begin : gen_bytes_check
    $fatal(1, "od_tcm: Bytes must be a power of two");
  end
  if ((Base & (Bytes - 1)) != 0) begin : gen_base_check
    $fatal(1, "od_tcm: Base must be aligned to Bytes");
  end
  if ((Banks == 0) || ((Banks & (Banks - 1)) != 0)) begin : gen_banks_check
    $fatal(1, "od_tcm: Cfg.tcm_banks must be a power of two of at least 1");
  end
  if (Bytes < 16 * Banks) begin : gen_bank_words_check
    $fatal(1, "od_tcm: Bytes must hold at least two 64-bit words per bank");
  end
  // A dual X/Y load needs an X bank and a Y bank in the same cycle. A forced slot refuses the
  // core one cycle on a bank and is followed by at least slv_starve_limit cycles without one;
  // with a limit of 0 or 1 the forced slots of the X and Y DTCMs can alternate and refuse
  // every cycle, so the dual load would never be granted.
  if (StarveLimit < 2) begin : gen_starve_limit_check
    $fatal(
        1,
        "od_tcm: Cfg.slv_starve_limit must be at least 2, or the forced slots of the ",
        "X and Y DTCMs can alternate and refuse a dual X/Y load in every cycle"
    );
  end

  // ------------------------------------------------------------------------------------------
  // Address decode
  // ------------------------------------------------------------------------------------------
  logic                core_in_range;
  logic                slv_in_range;
  logic [BankSelW-1:0] core_bank;
  logic [BankSelW-1:0] slv_bank;
  logic [  WordAW-1:0] core_word;
  logic [  WordAW-1:0] slv_word;

  assign core_in_range = od_in_region(core_req_i.addr, Base, Bytes);
  assign slv_in_range  = od_in_region(slv_req_i.addr, Base, Bytes);

  if (Banks > 1) begin : gen_bank_sel
    assign core_bank = core_req_i.addr[3+:BankBits];
    assign slv_bank  = slv_req_i.addr[3+:BankBits];
  end else begin : gen_bank_none
    assign core_bank = '0;
    assign slv_bank  = '0;
  end

  assign core_word = core_req_i.addr[WordLsb+:WordAW];
  assign slv_word  = slv_req_i.addr[WordLsb+:WordAW];

  // ------------------------------------------------------------------------------------------
  // Bank arbitration
  // ------------------------------------------------------------------------------------------
  logic [  Banks-1:0] core_hit;
  logic [  Banks-1:0] slv_hit;
  logic [  Banks-1:0] core_win;
  logic [  Banks-1:0] slv_win;
  logic [  Banks-1:0] refuse_d;
  logic [  Banks-1:0] refuse_q;
  logic [StarveW-1:0] starve_q  [Banks];
  logic [StarveW-1:0] starve_d  [Banks];
  logic [FETCH_W-1:0] bank_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                   ram_req;
    logic                   ram_we;
    logic [     WordAW-1:0] ram_addr;
    logic [    FETCH_W-1:0] ram_wdata;
    logic [FETCH_BYTES-1:0] ram_be;

    assign core_hit[b] = core_req_i.req && core_in_range && (core_bank == BankSelW'(b));
    assign slv_hit[b]  = slv_req_i.req && slv_in_range && (slv_bank == BankSelW'(b));

    // The slave wins when the core does not claim the bank or in its forced slot: both from
    // flops, so the slave's grant does not wait for the core's late address. The core wins
    // every request outside the forced slot (its claim covers it, so the slave stays off).
    assign slv_win[b]  = slv_hit[b] && (!core_claim_i[b] || refuse_q[b]);
    assign core_win[b] = core_hit[b] && !refuse_q[b] && !slv_win[b];

    // Consecutive refused cycles of the slave; cleared by a grant or when the slave leaves
    // the bank. The cycle after the StarveLimit-th refusal is the slave's forced slot, where
    // the slave wins, so the counter never passes StarveMax. A cycle the core claims and does
    // not use also counts: the claim is conservative.
    assign starve_d[b] = (slv_hit[b] && !slv_win[b]) ? starve_q[b] + 1'b1 : '0;
    assign refuse_d[b] = (starve_d[b] == StarveMax);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        starve_q[b] <= '0;
        refuse_q[b] <= 1'b0;
      end else begin
        starve_q[b] <= starve_d[b];
        refuse_q[b] <= refuse_d[b];
      end
    end

    always_comb begin
      if (slv_win[b]) begin
        ram_we = slv_req_i.we;
        ram_addr = slv_word;
        ram_wdata = slv_req_i.wdata;
        ram_be = slv_req_i.be;
      end else begin
        ram_we = core_req_i.we;
        ram_addr = core_word;
        ram_wdata = core_req_i.wdata;
        ram_be = core_req_i.be;
      end
    end

    assign ram_req = core_win[b] || slv_win[b];

    od_ram_1p #(
      .Depth(BankWords),
      .Width(FETCH_W)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .be_i   (ram_be),
      .rdata_o(bank_rdata[b])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Grants and responses
  // ------------------------------------------------------------------------------------------
  logic                core_gnt;
  logic                core_out_range;
  logic                core_read;
  logic                core_rvalid_q;
  logic                core_err_q;
  logic [BankSelW-1:0] core_bank_q;
  logic                slv_gnt;
  logic                slv_out_range;
  logic                slv_read;
  logic                slv_rvalid_q;
  logic                slv_err_q;
  logic [BankSelW-1:0] slv_bank_q;

  // A request outside the TCM is granted at once and answered with an error.
  assign core_out_range = core_req_i.req && !core_in_range;
  assign slv_out_range = slv_req_i.req && !slv_in_range;
  assign core_gnt = (core_win != '0) || core_out_range;
  assign slv_gnt = (slv_win != '0) || slv_out_range;
  assign core_read = (core_win != '0) && !core_req_i.we;
  assign slv_read = (slv_win != '0) && !slv_req_i.we;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rvalid_q <= 1'b0;
      core_err_q <= 1'b0;
      slv_rvalid_q <= 1'b0;
      slv_err_q <= 1'b0;
    end else begin
      core_rvalid_q <= core_read || core_out_range;
      core_err_q <= core_out_range;
      slv_rvalid_q <= slv_read || slv_out_range;
      slv_err_q <= slv_out_range;
    end
  end

  // Bank whose read data returns next cycle; reset so that rdata is never unknown.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_bank_q <= '0;
      slv_bank_q  <= '0;
    end else begin
      if (core_read) begin
        core_bank_q <= core_bank;
      end
      if (slv_read) begin
        slv_bank_q <= slv_bank;
      end
    end
  end

  assign core_refuse_o = refuse_q;

  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.gnt = core_gnt;
    core_rsp_o.rvalid = core_rvalid_q;
    core_rsp_o.rdata = core_err_q ? '0 : bank_rdata[core_bank_q];
    core_rsp_o.err = core_err_q;
  end

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.gnt = slv_gnt;
    slv_rsp_o.rvalid = slv_rvalid_q;
    slv_rsp_o.rdata = slv_err_q ? '0 : bank_rdata[slv_bank_q];
    slv_rsp_o.err = slv_err_q;
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------
`ifdef OD_ASSERT_ON
  localparam logic [StarveW-1:0] StarveLast = StarveW'(StarveLimit - 1);

  logic               core_rsp_due;
  logic               core_rsp_due_q;
  logic               core_err_due_q;
  logic               slv_rsp_due;
  logic               slv_rsp_due_q;
  logic               slv_err_due_q;
  logic [StarveW-1:0] slv_wait_q     [Banks];
  logic [  Banks-1:0] forced_due_q;

  // A response is due one cycle after a granted read or a granted out-of-range request.
  assign core_rsp_due = core_rsp_o.gnt && (!core_req_i.we || !core_in_range);
  assign slv_rsp_due  = slv_rsp_o.gnt && (!slv_req_i.we || !slv_in_range);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rsp_due_q <= 1'b0;
      core_err_due_q <= 1'b0;
      slv_rsp_due_q  <= 1'b0;
      slv_err_due_q  <= 1'b0;
    end else begin
      core_rsp_due_q <= core_rsp_due;
      core_err_due_q <= core_rsp_o.gnt && !core_in_range;
      slv_rsp_due_q  <= slv_rsp_due;
      slv_err_due_q  <= slv_rsp_o.gnt && !slv_in_range;
    end
  end

  a_core_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!core_rsp_o.gnt || core_req_i.req));
  a_slv_gnt_has_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!slv_rsp_o.gnt || slv_req_i.req));
  // rvalid exactly one cycle after a granted read or a granted out-of-range request, and err
  // exactly with the response to an out-of-range request.
  a_core_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (core_rsp_o.rvalid == core_rsp_due_q));
  a_slv_rvalid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slv_rsp_o.rvalid == slv_rsp_due_q));
  a_core_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (core_rsp_o.err == core_err_due_q));
  a_slv_err :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slv_rsp_o.err == slv_err_due_q));

  // slv_wait_q[b] counts, from the responses, the consecutive cycles the slave's request for
  // bank b was refused; forced_due_q[b] is the forced slot expected from that count.
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_check
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slv_wait_q[b]   <= '0;
        forced_due_q[b] <= 1'b0;
      end else begin
        forced_due_q[b] <= slv_hit[b] && !slv_rsp_o.gnt && (slv_wait_q[b] == StarveLast);
        if (!slv_hit[b] || slv_rsp_o.gnt) begin
          slv_wait_q[b] <= '0;
        end else if (slv_wait_q[b] != '1) begin
          slv_wait_q[b] <= slv_wait_q[b] + 1'b1;
        end
      end
    end

    // The core's claim covers every bank it requests.
    a_core_claim_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!core_hit[b] || core_claim_i[b]));
    // A core that reads core_refuse_o never requests a refused bank.
    if (CoreHonoursRefuse) begin : gen_refuse_honoured
      a_core_no_refused_req :
      assert property (@(posedge clk_i) disable iff (!rst_ni) (!(core_hit[b] && core_refuse_o[b])));
    end
    // At most one grant per bank per cycle.
    a_bank_one_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(core_win[b] && slv_win[b])));
    // Outside the forced slot the core wins every request; in it the core is refused.
    a_core_priority :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(core_hit[b] && !core_refuse_o[b]) || core_win[b]));
    a_core_refused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(core_refuse_o[b] && core_win[b])));
    // core_refuse_o is the decision registered at the end of the previous cycle.
    a_refuse_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (core_refuse_o[b] == forced_due_q[b]));
    // The slave's grant is a function of its request, the claim and the forced slot only: it
    // is granted where the core does not claim the bank or in the forced slot, else refused.
    a_slv_gnt_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && (!core_claim_i[b] || core_refuse_o[b])) || slv_rsp_o.gnt));
    a_slv_gnt_only_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && slv_rsp_o.gnt) || !core_claim_i[b] || core_refuse_o[b]));
    // The slave is refused at most StarveLimit consecutive cycles, then granted.
    a_slv_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(slv_wait_q[b]) <= StarveLimit));
    a_slv_starve_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && (slv_wait_q[b] == StarveMax)) || slv_rsp_o.gnt));
  end
`endif

endmodule
