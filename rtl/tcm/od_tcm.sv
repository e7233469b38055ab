// od_tcm: tightly coupled memory of Bytes bytes at Base with a core port and a slave port.
//
// Cfg.tcm_banks banks of 64-bit words, interleaved on address bit 3: bank b word w holds the
// TCM's 64-bit word w * banks + b. Each bank is one od_ram_1p (gen_bank[b].u_ram) of two
// 32-bit lanes with 7 check bits each: zeros, or with Cfg.tcm_ecc a (39,32) SECDED code (TCM
// page, "ECC": slave reads corrected inline, core ports raw with a registered indication one
// cycle after rvalid, merges corrected, write-back and scrub in unclaimed bank cycles only).
// Ports (od_tcm_req_t / od_tcm_rsp_t): rvalid and rdata follow one cycle after a granted
// read; a write returns no rvalid; a request outside [Base, Base + Bytes) is granted at once,
// changes nothing and returns rvalid = 1, err = 1, rdata = 0 a cycle later. A write with a
// lane partly enabled is a read-merge-write: read in the grant cycle, written in the next.
// Arbitration per bank, from flops only: core_claim_i[b] (the banks the core may request,
// from its flops) keeps the slave off bank b outside the slave's forced slot, set after
// Cfg.slv_starve_limit consecutive refused slave cycles. core_refuse_o[b] (a flop) marks a
// cycle in which bank b refuses the core: the forced slot or a read-merge-write's write
// cycle, both decided in the previous cycle. The core is granted every other request, so a
// core that reads core_refuse_o never needs the combinational gnt; the slave's grant never
// depends on core_req_i. Both ports are granted together on different banks. core_next_req_i:
// a second core read (fetch: the word after the fetch line) of a bank the core port does not
// address, granted like the core port, answered on core_next_rsp_o with the same latency.
module od_tcm
  import od_pkg::*;
  import od_tcm_ecc_pkg::*;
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
  input  logic                     clk_i,
  // the reset also disables the assertions, which sample it synchronously
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // core port (priority): request, response, banks the core may request this cycle (from
  // its flops) and banks refused to the core this cycle (from a flop)
  input  req_t                     core_req_i,
  output rsp_t                     core_rsp_o,
  input  logic [Cfg.tcm_banks-1:0] core_claim_i,
  output logic [Cfg.tcm_banks-1:0] core_refuse_o,
  // second core read port: a read of another bank than core_req_i's, in the same cycle
  input  req_t                     core_next_req_i = '0,
  output rsp_t                     core_next_rsp_o,
  // slave port (AXI slave), granted at the latest one cycle after the starvation limit
  input  req_t                     slv_req_i,
  output rsp_t                     slv_rsp_o,
  // ECC (Cfg.tcm_ecc = 1; with 0 the control is ignored and the outputs are 0): control
  // (initialization enable, scrub interval, counter clear, injection); outputs: status
  // (counters, first failing lane, scrub progress, initialization) and per read port a
  // registered error indication, two cycles after the grant (od_tcm_ecc_pkg)
  input  od_tcm_ecc_ctrl_t         ecc_ctrl_i = '0,
  output od_tcm_ecc_out_t          ecc_o
);

  localparam int unsigned Banks = Cfg.tcm_banks;
  localparam int unsigned BankBits = (Banks > 1) ? $clog2(Banks) : 0;
  localparam int unsigned BankSelW = od_clog2(Banks);
  localparam int unsigned BankWords = od_bank_words(Bytes, Banks);
  localparam int unsigned WordAW = od_clog2(BankWords);
  localparam int unsigned WordLsb = 3 + BankBits;
  localparam int unsigned StarveLimit = Cfg.slv_starve_limit;
  // A core read-merge-write can delay the forced slot by one cycle: one count past the limit.
  localparam int unsigned StarveW = od_clog2(StarveLimit + 2);
  localparam logic [StarveW-1:0] StarveMax = StarveW'(StarveLimit);
  localparam int unsigned Lanes = 2;
  localparam int unsigned LaneBytes = FETCH_BYTES / Lanes;
  localparam int unsigned CheckW = ECC_CHECK_W;
  localparam bit Ecc = (Cfg.tcm_ecc != 0);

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
  // A dual X/Y load needs an X bank and a Y bank in the same cycle. On one bank the core is
  // refused in bursts of at most two cycles (a forced slot and the write cycle of the slave's
  // read-merge-write there), each followed by at least slv_starve_limit cycles without one.
  // With a limit below 3 the bursts of the X and Y DTCMs can alternate and refuse every cycle,
  // so the dual load would never be granted.
  if (Cfg.tcm_ecc > 1) begin : gen_ecc_check
    $fatal(1, "od_tcm: Cfg.tcm_ecc must be 0 or 1");
  end
  if (Lanes * ECC_DATA_W != FETCH_W) begin : gen_lanes_check
    $fatal(1, "od_tcm: a bank word must be whole ECC lanes");
  end
  if (StarveLimit < 3) begin : gen_starve_limit_check
    $fatal(
        1,
        "od_tcm: Cfg.slv_starve_limit must be at least 3, or the refused cycles of the X and ",
        "Y DTCMs (forced slot and read-merge-write) can alternate and refuse a dual X/Y load ",
        "in every cycle"
    );
  end

  // ------------------------------------------------------------------------------------------
  // Address decode; a write is partial when a lane has some but not all byte enables set
  // ------------------------------------------------------------------------------------------
  logic                core_in_range;
  logic                slv_in_range;
  logic [BankSelW-1:0] core_bank;
  logic [BankSelW-1:0] slv_bank;
  logic [  WordAW-1:0] core_word;
  logic [BankSelW-1:0] next_bank;
  logic [  WordAW-1:0] next_word;
  logic                next_in_range;
  logic [  WordAW-1:0] slv_word;
  logic                core_partial;
  logic                slv_partial;

  assign core_in_range = od_in_region(core_req_i.addr, Base, Bytes);
  assign slv_in_range  = od_in_region(slv_req_i.addr, Base, Bytes);

  if (Banks > 1) begin : gen_bank_sel
    assign core_bank = core_req_i.addr[3+:BankBits];
    assign next_bank = core_next_req_i.addr[3+:BankBits];
    assign slv_bank  = slv_req_i.addr[3+:BankBits];
  end else begin : gen_bank_none
    assign core_bank = '0;
    assign next_bank = '0;
    assign slv_bank  = '0;
  end

  assign core_word = core_req_i.addr[WordLsb+:WordAW];
  assign next_word = core_next_req_i.addr[WordLsb+:WordAW];
  assign next_in_range = od_in_region(core_next_req_i.addr, Base, Bytes);

  // The second port only reads: its write fields are not used.
  logic unused_next;
  assign unused_next = ^{core_next_req_i.we, core_next_req_i.wdata, core_next_req_i.be};
  assign slv_word  = slv_req_i.addr[WordLsb+:WordAW];

  // Lanes touched by byte enables be: any enable set; lanes that need a merge: some but not all.
  function automatic logic [Lanes-1:0] lanes_touched(input logic [FETCH_BYTES-1:0] be);
    for (int unsigned l = 0; l < Lanes; l++) begin
      lanes_touched[l] = (be[l*LaneBytes+:LaneBytes] != '0);
    end
  endfunction

  function automatic logic [Lanes-1:0] lanes_partial(input logic [FETCH_BYTES-1:0] be);
    for (int unsigned l = 0; l < Lanes; l++) begin
      lanes_partial[l] = (be[l*LaneBytes+:LaneBytes] != '0) && (be[l*LaneBytes+:LaneBytes] != '1);
    end
  endfunction

  assign core_partial = core_req_i.we && (lanes_partial(core_req_i.be) != '0);
  assign slv_partial  = slv_req_i.we && (lanes_partial(slv_req_i.be) != '0);

  // ------------------------------------------------------------------------------------------
  // Bank arbitration, read-merge-write and RAMs
  // ------------------------------------------------------------------------------------------
  // Source of a bank's read, whose data the bank's decoder sees in the next cycle.
  typedef enum logic [2:0] {
    SrcNone,
    SrcCore,
    SrcNext,
    SrcSlv,
    SrcCoreMerge,
    SrcSlvMerge,
    SrcScrub
  } rd_src_e;

  logic [  Banks-1:0] core_hit;
  logic [  Banks-1:0] slv_hit;
  logic [  Banks-1:0] core_win;
  logic [  Banks-1:0] next_hit;
  logic [  Banks-1:0] next_win;
  logic [  Banks-1:0] slv_win;
  logic [  Banks-1:0] forced_d;
  logic [  Banks-1:0] forced_q;
  logic [  Banks-1:0] rmw_d;
  logic [  Banks-1:0] rmw_q;
  logic [  Banks-1:0] rmw_slv_q;
  logic [  Banks-1:0] refuse_q;
  logic [StarveW-1:0] starve_q  [Banks];
  logic [StarveW-1:0] starve_d  [Banks];
  logic [FETCH_W-1:0] bank_rdata[Banks];
  // ECC, all 0 with Cfg.tcm_ecc = 0: initialization engine (ports refused while busy), the
  // background cycles (write-back of a corrected word, scrub read) taken only where no port
  // claims the bank, injection into the next port write, and the bank decoders' results
  logic                      init_busy;
  logic                      init_write;
  logic [        WordAW-1:0] init_word;
  logic [         Banks-1:0] wb_go;
  logic [         Banks-1:0] wb_pend;
  logic [         Banks-1:0] scrub_go;
  logic                      scrub_req;
  logic [      BankSelW-1:0] scrub_bank;
  logic [        WordAW-1:0] scrub_word;
  logic [         Banks-1:0] port_write;
  logic                      inj_pend_q;
  logic [       FETCH_W-1:0] inj_data_q;
  logic [Lanes * CheckW-1:0] inj_check_q;
  logic [       FETCH_W-1:0] dec_data  [Banks];
  logic [         Lanes-1:0] dec_single[Banks];
  logic [         Lanes-1:0] dec_double[Banks];
  logic [         Lanes-1:0] dec_refused[Banks];
  logic [Lanes * CheckW-1:0] dec_syndrome[Banks];
  rd_src_e                   dec_src[Banks];
  logic [        WordAW-1:0] dec_word[Banks];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                       ram_req;
    logic                       ram_we;
    logic [         WordAW-1:0] ram_addr;
    logic [        FETCH_W-1:0] ram_wdata;
    logic [          Lanes-1:0] ram_lane_we;
    logic [        FETCH_W-1:0] ram_wdata_inj;
    logic [ Lanes * CheckW-1:0] ram_wcheck;
    logic [ Lanes * CheckW-1:0] ram_rcheck;
    logic [         WordAW-1:0] rmw_addr_q;
    logic [        FETCH_W-1:0] rmw_wdata_q;
    logic [    FETCH_BYTES-1:0] rmw_be_q;
    logic [        FETCH_W-1:0] rmw_merged;
    logic [        FETCH_W-1:0] rmw_base;
    logic [          Lanes-1:0] rmw_lane_we;
    logic                       slv_refused;
    logic                       bg_idle;
    logic [         WordAW-1:0] wb_word_q;
    logic [        FETCH_W-1:0] wb_data_q;
    logic [          Lanes-1:0] wb_lane_q;

    assign core_hit[b] = core_req_i.req && core_in_range && (core_bank == BankSelW'(b));
    assign slv_hit[b]  = slv_req_i.req && slv_in_range && (slv_bank == BankSelW'(b));

    // The write cycle of a read-merge-write takes the bank. Otherwise the slave wins when the
    // core does not claim the bank or in its forced slot, both from flops, so the slave's grant
    // does not wait for the core's late address; the core wins every other request (its claim
    // covers it, so the slave stays off). While the initialization engine runs, neither wins.
    assign slv_win[b]  = slv_hit[b] && !rmw_q[b] && (!core_claim_i[b] || forced_q[b]) &&
                         !init_busy;
    assign core_win[b] = core_hit[b] && !refuse_q[b] && !slv_win[b] && !init_busy;
    // The second read takes a bank the core port leaves free, with the core port's priority.
    assign next_hit[b] = core_next_req_i.req && next_in_range && (next_bank == BankSelW'(b)) &&
                         !core_hit[b];
    assign next_win[b] = next_hit[b] && !refuse_q[b] && !slv_win[b] && !init_busy;

    // A partial write granted now is read now and written in the next cycle.
    assign rmw_d[b] = (core_win[b] && core_partial) || (slv_win[b] && slv_partial);

    // Consecutive refused cycles of the slave; cleared by a grant or when the slave leaves the
    // bank, and not counted in the write cycle of the slave's own read-merge-write. The cycle
    // after the StarveLimit-th refusal is the forced slot. If it is also the write cycle of a
    // core read-merge-write, the write takes the bank, the slave's refusal counts once more
    // and the next cycle is a forced slot again. A cycle the core claims and does not use
    // also counts: the claim is conservative. Initialization cycles do not count.
    assign slv_refused = slv_hit[b] && !slv_win[b] && !(rmw_q[b] && rmw_slv_q[b]) && !init_busy;
    assign starve_d[b] = slv_refused ? starve_q[b] + 1'b1 : '0;
    assign forced_d[b] = (starve_d[b] >= StarveMax);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        starve_q[b]  <= '0;
        forced_q[b]  <= 1'b0;
        rmw_q[b]     <= 1'b0;
        rmw_slv_q[b] <= 1'b0;
        refuse_q[b]  <= 1'b0;
      end else begin
        starve_q[b]  <= starve_d[b];
        forced_q[b]  <= forced_d[b];
        rmw_q[b]     <= rmw_d[b];
        rmw_slv_q[b] <= slv_win[b] && slv_partial;
        refuse_q[b]  <= forced_d[b] || rmw_d[b];
      end
    end

    // Address, data and byte enables of the pending merge.
    always_ff @(posedge clk_i) begin
      if (rmw_d[b]) begin
        if (slv_win[b]) begin
          rmw_addr_q  <= slv_word;
          rmw_wdata_q <= slv_req_i.wdata;
          rmw_be_q    <= slv_req_i.be;
        end else begin
          rmw_addr_q  <= core_word;
          rmw_wdata_q <= core_req_i.wdata;
          rmw_be_q    <= core_req_i.be;
        end
      end
    end

    // The read data of the merge's read cycle is valid in the write cycle: the bank took no
    // access in between, so no write can be pending on the word and no bypass is needed. With
    // ECC the merge takes the corrected read data, writes the touched lanes and every lane
    // corrected, and refuses a lane with an uncorrectable error (its old code word stays).
    assign rmw_base = Ecc ? dec_data[b] : bank_rdata[b];
    always_comb begin
      for (int unsigned k = 0; k < FETCH_BYTES; k++) begin
        rmw_merged[8*k+:8] = rmw_be_q[k] ? rmw_wdata_q[8*k+:8] : rmw_base[8*k+:8];
      end
    end
    assign rmw_lane_we = Ecc ? ((lanes_touched(rmw_be_q) | dec_single[b]) & ~dec_double[b]) :
                               lanes_touched(rmw_be_q);

    // A bank cycle nobody claims: no core claim, no slave request, no merge write, no
    // initialization (all from flops or request flops of the ports, never the core address).
    assign bg_idle     = !core_claim_i[b] && !slv_hit[b] && !rmw_q[b] && !init_busy;
    assign wb_go[b]    = bg_idle && wb_pend[b];
    assign scrub_go[b] = bg_idle && !wb_pend[b] && scrub_req && (scrub_bank == BankSelW'(b));

    always_comb begin
      if (init_busy) begin
        ram_we      = init_write;
        ram_addr    = init_word;
        ram_wdata   = '0;
        ram_lane_we = '1;
      end else if (rmw_q[b]) begin
        ram_we      = 1'b1;
        ram_addr    = rmw_addr_q;
        ram_wdata   = rmw_merged;
        ram_lane_we = rmw_lane_we;
      end else if (slv_win[b]) begin
        ram_we      = slv_req_i.we && !slv_partial;
        ram_addr    = slv_word;
        ram_wdata   = slv_req_i.wdata;
        ram_lane_we = lanes_touched(slv_req_i.be);
      end else if (next_win[b]) begin
        ram_we      = 1'b0;
        ram_addr    = next_word;
        ram_wdata   = '0;
        ram_lane_we = '0;
      end else if (wb_go[b]) begin
        ram_we      = 1'b1;
        ram_addr    = wb_word_q;
        ram_wdata   = wb_data_q;
        ram_lane_we = wb_lane_q;
      end else if (scrub_go[b]) begin
        ram_we      = 1'b0;
        ram_addr    = scrub_word;
        ram_wdata   = '0;
        ram_lane_we = '0;
      end else begin
        ram_we      = core_req_i.we && !core_partial;
        ram_addr    = core_word;
        ram_wdata   = core_req_i.wdata;
        ram_lane_we = lanes_touched(core_req_i.be);
      end
    end

    assign ram_req = rmw_q[b] || core_win[b] || slv_win[b] || next_win[b] || init_write ||
                     wb_go[b] || scrub_go[b];
    // A write of a port (core, slave, merge), the only writes an armed injection changes.
    assign port_write[b] = (rmw_q[b] || core_win[b] || slv_win[b]) && ram_we;

    if (Ecc) begin : gen_ecc
      rd_src_e              rd_src_q;
      rd_src_e              rd_src_d;
      logic [   WordAW-1:0] rd_word_q;
      logic [    Lanes-1:0] wb_lane_d;
      logic [    Lanes-1:0] wr_hit_rd;
      logic [    Lanes-1:0] wr_hit_wb;
      logic [    Lanes-1:0] wr_lanes;
      logic                 rd_valid;
      logic                 inj_now;
      logic [    Lanes-1:0] dec_single_raw;
      logic [    Lanes-1:0] dec_double_raw;

      // Encoder per lane on the RAM's write data: every write path (port writes, merges,
      // write-backs, initialization) passes through it. An armed injection flips the chosen
      // bits of the code word of the first port write after it.
      assign inj_now = inj_pend_q && port_write[b];
      assign ram_wdata_inj = ram_wdata ^ (inj_now ? inj_data_q : '0);
      for (genvar l = 0; l < Lanes; l++) begin : gen_lane
        logic [CheckW-1:0] check;
        logic [CheckW-1:0] syndrome;

        od_secded_enc u_enc (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .data_i (ram_wdata[l*ECC_DATA_W+:ECC_DATA_W]),
          .check_o(check)
        );
        assign ram_wcheck[l*CheckW+:CheckW] = check ^ (inj_now ? inj_check_q[l*CheckW+:CheckW] :
                                                                 '0);

        // Decoder per lane on the RAM's read data: a bank does one access per cycle, so its
        // decoder serves the read port, the merge or the scrubber that read it.
        od_secded_dec u_dec (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .data_i    (bank_rdata[b][l*ECC_DATA_W+:ECC_DATA_W]),
          .check_i   (ram_rcheck[l*CheckW+:CheckW]),
          .data_o    (dec_data[b][l*ECC_DATA_W+:ECC_DATA_W]),
          .syndrome_o(syndrome),
          .single_o  (dec_single_raw[l]),
          .double_o  (dec_double_raw[l])
        );
        assign dec_syndrome[b][l*CheckW+:CheckW] = syndrome;
      end

      // Source and word of the bank's read, registered with the access: the decoder's result
      // in the next cycle belongs to it.
      always_comb begin
        rd_src_d = SrcNone;
        if (!init_busy) begin
          if (rmw_d[b]) begin
            rd_src_d = slv_win[b] ? SrcSlvMerge : SrcCoreMerge;
          end else if (slv_win[b] && !slv_req_i.we) begin
            rd_src_d = SrcSlv;
          end else if (next_win[b]) begin
            rd_src_d = SrcNext;
          end else if (scrub_go[b]) begin
            rd_src_d = SrcScrub;
          end else if (core_win[b] && !core_req_i.we) begin
            rd_src_d = SrcCore;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_src_q <= SrcNone;
        end else begin
          rd_src_q <= rd_src_d;
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_src_d != SrcNone) begin
          rd_word_q <= ram_addr;
        end
      end

      assign rd_valid = (rd_src_q != SrcNone);
      assign dec_single[b] = rd_valid ? dec_single_raw : '0;
      assign dec_double[b] = rd_valid ? dec_double_raw : '0;
      assign dec_refused[b] = (rd_src_q inside {SrcCoreMerge, SrcSlvMerge}) ?
                              (lanes_touched(rmw_be_q) & dec_double[b]) : '0;
      assign dec_src[b] = rd_src_q;
      assign dec_word[b] = rd_word_q;

      // Write-back register: the corrected lanes of a read (not of a merge, which writes its
      // corrections itself), taken when it is empty. A port write to the word, now or before
      // the write-back is performed, drops the lanes it writes, so a write-back never
      // overwrites newer data. A correction found while the register is full is not written
      // back (it is counted; the scrubber finds it again).
      assign wr_lanes  = (ram_req && ram_we) ? ram_lane_we : '0;
      assign wr_hit_rd = (ram_addr == rd_word_q) ? wr_lanes : '0;
      assign wr_hit_wb = (ram_addr == wb_word_q) ? wr_lanes : '0;

      always_comb begin
        if (wb_go[b]) begin
          wb_lane_d = '0;
        end else if (!wb_pend[b] && (rd_src_q inside {SrcCore, SrcNext, SrcSlv, SrcScrub})) begin
          wb_lane_d = dec_single[b] & ~wr_hit_rd;
        end else begin
          wb_lane_d = wb_lane_q & ~wr_hit_wb;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wb_lane_q <= '0;
        end else begin
          wb_lane_q <= wb_lane_d;
        end
      end

      always_ff @(posedge clk_i) begin
        if (!wb_pend[b] && rd_valid) begin
          wb_word_q <= rd_word_q;
          wb_data_q <= dec_data[b];
        end
      end

      assign wb_pend[b] = (wb_lane_q != '0);
    end else begin : gen_no_ecc
      // The check bits are written as zeros and not read.
      assign ram_wdata_inj = ram_wdata;
      assign ram_wcheck    = '0;
      assign dec_data[b]   = '0;
      assign dec_single[b] = '0;
      assign dec_double[b] = '0;
      assign dec_refused[b] = '0;
      assign dec_syndrome[b] = '0;
      assign dec_src[b]    = SrcNone;
      assign dec_word[b]   = '0;
      assign wb_pend[b]    = 1'b0;
      assign wb_lane_q     = '0;
      assign wb_word_q     = '0;
      assign wb_data_q     = '0;
      logic unused_rcheck;
      assign unused_rcheck = ^ram_rcheck;
    end

    od_ram_1p #(
      .Depth (BankWords),
      .Width (FETCH_W),
      .Lanes (Lanes),
      .CheckW(CheckW)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ram_req),
      .we_i     (ram_we),
      .addr_i   (ram_addr),
      .lane_we_i(ram_lane_we),
      .wdata_i  (ram_wdata_inj),
      .wcheck_i (ram_wcheck),
      .rdata_o  (bank_rdata[b]),
      .rcheck_o (ram_rcheck)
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
  logic                next_read;
  logic                next_rvalid_q;
  logic [BankSelW-1:0] next_bank_q;
  // slave read data (corrected with ECC) and an uncorrectable error in it
  logic [ FETCH_W-1:0] slv_rdata_sel;
  logic                slv_uncorr;

  // A request outside the TCM is granted at once and answered with an error.
  assign core_out_range = core_req_i.req && !core_in_range;
  assign slv_out_range = slv_req_i.req && !slv_in_range;
  assign core_gnt = (core_win != '0) || core_out_range;
  assign slv_gnt = (slv_win != '0) || slv_out_range;
  assign core_read = (core_win != '0) && !core_req_i.we;
  assign slv_read = (slv_win != '0) && !slv_req_i.we;
  assign next_read = (next_win != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_rvalid_q <= 1'b0;
      core_err_q <= 1'b0;
      next_rvalid_q <= 1'b0;
      slv_rvalid_q <= 1'b0;
      slv_err_q <= 1'b0;
    end else begin
      core_rvalid_q <= core_read || core_out_range;
      next_rvalid_q <= next_read;
      core_err_q <= core_out_range;
      slv_rvalid_q <= slv_read || slv_out_range;
      slv_err_q <= slv_out_range;
    end
  end

  // Bank whose read data returns next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_bank_q <= '0;
      slv_bank_q  <= '0;
      next_bank_q <= '0;
    end else begin
      if (next_read) begin
        next_bank_q <= next_bank;
      end
      if (core_read) begin
        core_bank_q <= core_bank;
      end
      if (slv_read) begin
        slv_bank_q <= slv_bank;
      end
    end
  end

  // The initialization engine's refusal comes from its state flop and a static input.
  assign core_refuse_o = refuse_q | {Banks{init_busy}};

  // rdata is zero outside a response without error: the RAM's read data is valid only in
  // the cycle after a read.

  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.gnt = core_gnt;
    core_rsp_o.rvalid = core_rvalid_q;
    core_rsp_o.rdata = (core_rvalid_q && !core_err_q) ? bank_rdata[core_bank_q] : '0;
    core_rsp_o.err = core_err_q;
  end

  // The second read is granted only inside the TCM; outside it is refused, never answered.
  always_comb begin
    core_next_rsp_o = '0;
    core_next_rsp_o.gnt = next_read;
    core_next_rsp_o.rvalid = next_rvalid_q;
    core_next_rsp_o.rdata = next_rvalid_q ? bank_rdata[next_bank_q] : '0;
    core_next_rsp_o.err = 1'b0;
  end

  always_comb begin
    slv_rsp_o = '0;
    slv_rsp_o.gnt = slv_gnt;
    slv_rsp_o.rvalid = slv_rvalid_q;
    slv_rsp_o.rdata = (slv_rvalid_q && !slv_err_q && !slv_uncorr) ? slv_rdata_sel : '0;
    slv_rsp_o.err = slv_err_q || slv_uncorr;
  end

  // ------------------------------------------------------------------------------------------
  // ECC: initialization, scrubbing, injection, error indications and status
  // ------------------------------------------------------------------------------------------
  od_tcm_ecc_stat_t ecc_stat_o;
  od_tcm_ecc_err_t  core_ecc_o;
  od_tcm_ecc_err_t  next_ecc_o;
  od_tcm_ecc_err_t  slv_ecc_o;

  assign ecc_o = '{stat: ecc_stat_o, core: core_ecc_o, next: next_ecc_o, slv: slv_ecc_o};

  if (Ecc) begin : gen_ecc_tcm
    localparam int unsigned IndexW = WordAW + BankBits;
    localparam int unsigned EvtW = od_clog2(Banks * Lanes + 1);

    function automatic logic [ECC_COUNT_W-1:0] sat_add(input logic [ECC_COUNT_W-1:0] count,
                                                       input logic [EvtW-1:0] inc);
      logic [ECC_COUNT_W:0] sum;
      sum = {1'b0, count} + (ECC_COUNT_W + 1)'(inc);
      return sum[ECC_COUNT_W] ? '1 : sum[ECC_COUNT_W-1:0];
    endfunction

    logic [     IndexW-1:0] scrub_index;
    logic [ECC_COUNT_W-1:0] scrub_passes;
    logic                   init_done;
    rd_src_e                evt_src_q      [Banks];
    logic [      Lanes-1:0] evt_single_q   [Banks];
    logic [      Lanes-1:0] evt_double_q   [Banks];
    logic [      Lanes-1:0] evt_refused_q  [Banks];
    logic [Lanes*CheckW-1:0] evt_syndrome_q[Banks];
    logic [     WordAW-1:0] evt_word_q     [Banks];
    od_tcm_ecc_err_t        evt_err        [Banks];
    logic [ECC_COUNT_W-1:0] corr_q;
    logic [ECC_COUNT_W-1:0] corr_d;
    logic [ECC_COUNT_W-1:0] uncorr_q;
    logic [ECC_COUNT_W-1:0] uncorr_d;
    logic [       EvtW-1:0] n_single;
    logic [       EvtW-1:0] n_double;
    logic                   first_valid_q;
    logic                   first_double_q;
    logic [           31:0] first_addr_q;
    logic [     CheckW-1:0] first_syndrome_q;
    logic                   first_take;
    logic                   first_double_d;
    logic [           31:0] first_addr_d;
    logic [     CheckW-1:0] first_syndrome_d;

    od_tcm_init #(
      .Words(BankWords)
    ) u_init (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ecc_ctrl_i.init_en),
      .busy_o (init_busy),
      .write_o(init_write),
      .word_o (init_word),
      .done_o (init_done)
    );

    od_tcm_scrub #(
      .Banks    (Banks),
      .Words    (BankWords),
      .IntervalW(ECC_INTERVAL_W),
      .PassW    (ECC_COUNT_W)
    ) u_scrub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (!init_busy),
      .interval_i(ecc_ctrl_i.scrub_interval),
      .req_o     (scrub_req),
      .bank_o    (scrub_bank),
      .word_o    (scrub_word),
      .go_i      (scrub_go != '0),
      .index_o   (scrub_index),
      .passes_o  (scrub_passes)
    );

    // Injection: armed by a pulse, applied to every port write of the first cycle with one.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        inj_pend_q <= 1'b0;
      end else begin
        inj_pend_q <= ecc_ctrl_i.inj_arm || (inj_pend_q && (port_write == '0));
      end
    end

    always_ff @(posedge clk_i) begin
      if (ecc_ctrl_i.inj_arm) begin
        inj_data_q  <= ecc_ctrl_i.inj_data;
        inj_check_q <= ecc_ctrl_i.inj_check;
      end
    end

    // Decoder results of each bank, registered: the error indications and the status are
    // one cycle behind the read data and never in its path.
    for (genvar b = 0; b < Banks; b++) begin : gen_evt
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          evt_src_q[b]     <= SrcNone;
          evt_single_q[b]  <= '0;
          evt_double_q[b]  <= '0;
          evt_refused_q[b] <= '0;
        end else begin
          evt_src_q[b]     <= dec_src[b];
          evt_single_q[b]  <= dec_single[b];
          evt_double_q[b]  <= dec_double[b];
          evt_refused_q[b] <= dec_refused[b];
        end
      end

      always_ff @(posedge clk_i) begin
        if (dec_src[b] != SrcNone) begin
          evt_syndrome_q[b] <= dec_syndrome[b];
          evt_word_q[b]     <= dec_word[b];
        end
      end

      always_comb begin
        evt_err[b]          = '0;
        evt_err[b].valid    = (evt_single_q[b] | evt_double_q[b]) != '0;
        evt_err[b].corr     = evt_single_q[b];
        evt_err[b].uncorr   = evt_double_q[b];
        evt_err[b].refused  = evt_refused_q[b];
        evt_err[b].syndrome = evt_syndrome_q[b];
        evt_err[b].addr     = Base | (32'(evt_word_q[b]) << WordLsb) | 32'(b << 3);
      end
    end

    // Per port: the bank its read (or merge) of two cycles ago used; a port reads one bank
    // per cycle.
    always_comb begin
      core_ecc_o = '0;
      next_ecc_o = '0;
      slv_ecc_o  = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (evt_err[b].valid) begin
          if (evt_src_q[b] inside {SrcCore, SrcCoreMerge}) begin
            core_ecc_o = evt_err[b];
          end
          if (evt_src_q[b] == SrcNext) begin
            next_ecc_o = evt_err[b];
          end
          if (evt_src_q[b] inside {SrcSlv, SrcSlvMerge}) begin
            slv_ecc_o = evt_err[b];
          end
        end
      end
    end

    // Counters of corrected and uncorrectable lanes (saturating) and the first failing lane
    // since reset or the last clear (the lowest bank and lane of its cycle).
    always_comb begin
      n_single = '0;
      n_double = '0;
      first_take = 1'b0;
      first_double_d = 1'b0;
      first_addr_d = '0;
      first_syndrome_d = '0;
      for (int unsigned b = Banks; b > 0; b--) begin
        for (int unsigned l = Lanes; l > 0; l--) begin
          n_single = n_single + EvtW'(evt_single_q[b-1][l-1]);
          n_double = n_double + EvtW'(evt_double_q[b-1][l-1]);
          if (evt_single_q[b-1][l-1] || evt_double_q[b-1][l-1]) begin
            first_take = 1'b1;
            first_double_d = evt_double_q[b-1][l-1];
            first_addr_d = evt_err[b-1].addr | 32'((l - 1) * 4);
            first_syndrome_d = evt_syndrome_q[b-1][(l-1)*CheckW+:CheckW];
          end
        end
      end
    end

    assign corr_d   = sat_add(corr_q, n_single);
    assign uncorr_d = sat_add(uncorr_q, n_double);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        corr_q        <= '0;
        uncorr_q      <= '0;
        first_valid_q <= 1'b0;
      end else if (ecc_ctrl_i.clear) begin
        corr_q        <= '0;
        uncorr_q      <= '0;
        first_valid_q <= 1'b0;
      end else begin
        corr_q        <= corr_d;
        uncorr_q      <= uncorr_d;
        first_valid_q <= first_valid_q || first_take;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!first_valid_q && first_take) begin
        first_double_q   <= first_double_d;
        first_addr_q     <= first_addr_d;
        first_syndrome_q <= first_syndrome_d;
      end
    end

    always_comb begin
      ecc_stat_o                = '0;
      ecc_stat_o.init_busy      = init_busy;
      ecc_stat_o.init_done      = init_done;
      ecc_stat_o.inj_pending    = inj_pend_q;
      ecc_stat_o.scrub_addr     = Base | (32'(scrub_index) << 3);
      ecc_stat_o.scrub_passes   = scrub_passes;
      ecc_stat_o.corrected      = corr_q;
      ecc_stat_o.uncorrectable  = uncorr_q;
      ecc_stat_o.first_valid    = first_valid_q;
      ecc_stat_o.first_uncorr   = first_valid_q && first_double_q;
      ecc_stat_o.first_addr     = first_valid_q ? first_addr_q : '0;
      ecc_stat_o.first_syndrome = first_valid_q ? first_syndrome_q : '0;
    end

    // Slave reads: corrected inline; an uncorrectable lane answers err (SLVERR) without data.
    assign slv_rdata_sel = dec_data[slv_bank_q];
    assign slv_uncorr    = slv_rvalid_q && !slv_err_q && (dec_double[slv_bank_q] != '0);
  end else begin : gen_no_ecc_tcm
    assign init_busy     = 1'b0;
    assign init_write    = 1'b0;
    assign init_word     = '0;
    assign scrub_req     = 1'b0;
    assign scrub_bank    = '0;
    assign scrub_word    = '0;
    assign inj_pend_q    = 1'b0;
    assign inj_data_q    = '0;
    assign inj_check_q   = '0;
    assign ecc_stat_o    = '0;
    assign core_ecc_o    = '0;
    assign next_ecc_o    = '0;
    assign slv_ecc_o     = '0;
    assign slv_rdata_sel = bank_rdata[slv_bank_q];
    assign slv_uncorr    = 1'b0;
    // the ECC control inputs and the (constant) ECC signals are not used without ECC
    logic unused_ecc;
    always_comb begin
      unused_ecc = ^{ecc_ctrl_i, wb_go, scrub_go, port_write, inj_pend_q, inj_data_q, inj_check_q};
      for (int unsigned b = 0; b < Banks; b++) begin
        unused_ecc = unused_ecc ^ (^{dec_refused[b], dec_syndrome[b], dec_src[b], dec_word[b]});
      end
    end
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
  logic               core_merge;
  logic               slv_merge;
  logic [StarveW-1:0] slv_wait_q     [Banks];
  logic [  Banks-1:0] forced_due_q;
  logic [  Banks-1:0] merge_due_q;
  logic [  Banks-1:0] slv_merge_due_q;

  // A response is due one cycle after a granted read or a granted out-of-range request.
  assign core_rsp_due = core_rsp_o.gnt && (!core_req_i.we || !core_in_range);
  assign slv_rsp_due  = slv_rsp_o.gnt && (!slv_req_i.we || !slv_in_range);

  // A granted in-range write with a lane of 1 to 3 byte enables needs a merge.
  assign core_merge = core_rsp_o.gnt && core_in_range && core_req_i.we &&
      ((core_req_i.be[3:0] != 4'h0 && core_req_i.be[3:0] != 4'hf) ||
       (core_req_i.be[7:4] != 4'h0 && core_req_i.be[7:4] != 4'hf));
  assign slv_merge = slv_rsp_o.gnt && slv_in_range && slv_req_i.we &&
      ((slv_req_i.be[3:0] != 4'h0 && slv_req_i.be[3:0] != 4'hf) ||
       (slv_req_i.be[7:4] != 4'h0 && slv_req_i.be[7:4] != 4'hf));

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

  // With ECC an uncorrectable slave read also answers err, without data.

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slv_rsp_o.err == (slv_err_due_q || slv_uncorr)));
  a_slv_err_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!slv_rsp_o.err || (slv_rsp_o.rdata == '0)));

  // Per bank, from the ports alone: slv_wait_q[b] counts the consecutive cycles the slave's
  // request for bank b was refused, except the write cycle of its own merge; merge_due_q[b]
  // marks the write cycle of a merge granted on b in the previous cycle; forced_due_q[b] the
  // forced slot expected from the count (postponed by a merge's write cycle).
  for (genvar b = 0; b < Banks; b++) begin : gen_bank_check
    logic merge_now;
    logic slv_counted;

    assign merge_now   = (core_merge && core_hit[b]) || (slv_merge && slv_hit[b]);
    assign slv_counted = slv_hit[b] && !slv_rsp_o.gnt && !slv_merge_due_q[b] && !init_busy;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slv_wait_q[b]      <= '0;
        forced_due_q[b]    <= 1'b0;
        merge_due_q[b]     <= 1'b0;
        slv_merge_due_q[b] <= 1'b0;
      end else begin
        forced_due_q[b]    <= slv_counted && (slv_wait_q[b] >= StarveLast) && !merge_now;
        merge_due_q[b]     <= merge_now;
        slv_merge_due_q[b] <= slv_merge && slv_hit[b];
        if (slv_counted) begin
          slv_wait_q[b] <= slv_wait_q[b] + 1'b1;
        end else begin
          slv_wait_q[b] <= '0;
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
    // At most one grant per bank per cycle, and none in a merge's write cycle.
    a_bank_one_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(core_win[b] && slv_win[b])));
    a_next_one_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(next_win[b] && (core_win[b] || slv_win[b] || rmw_q[b]))));
    a_next_claimed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!next_hit[b] || core_claim_i[b]));
    a_next_read_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!next_hit[b] || !core_next_req_i.we));
    a_bank_merge_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(merge_due_q[b] && (core_win[b] || slv_win[b]))));
    // Outside a refused cycle the core wins every request; in one it is refused.
    a_core_priority :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(core_hit[b] && !core_refuse_o[b]) || core_win[b]));
    a_core_refused :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(core_refuse_o[b] && core_win[b])));
    // core_refuse_o is the decision registered at the end of the previous cycle: the forced
    // slot or a merge's write cycle, never both.
    a_refuse_registered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (core_refuse_o[b] == (forced_due_q[b] || merge_due_q[b] || init_busy)));
    a_forced_not_merge :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!(forced_due_q[b] && merge_due_q[b])));
    // The slave's grant is a function of its request, the claim and the refused-cycle flops
    // only: granted where no merge writes and the core does not claim the bank or in the
    // forced slot, else refused.
    a_slv_gnt_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && !merge_due_q[b] && !init_busy &&
         (!core_claim_i[b] || forced_due_q[b])) || slv_rsp_o.gnt));
    a_slv_gnt_only_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && slv_rsp_o.gnt) ||
        (!merge_due_q[b] && !init_busy && (!core_claim_i[b] || forced_due_q[b]))));
    // The slave is refused at most StarveLimit + 1 consecutive counted cycles, then granted.
    a_slv_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(slv_wait_q[b]) <= StarveLimit + 1));
    a_slv_starve_gnt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(slv_hit[b] && (32'(slv_wait_q[b]) == StarveLimit + 1)) || slv_rsp_o.gnt));
    // ECC background cycles (write-back, scrub read) only where no port claims the bank, and
    // the bank's accesses of a cycle come from one source.
    a_bg_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(wb_go[b] || scrub_go[b]) || (!core_claim_i[b] && !slv_hit[b] && !rmw_q[b])));
    a_bg_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(wb_go[b] || scrub_go[b]) || !(core_win[b] || slv_win[b] || next_win[b])));
    a_init_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!init_busy || !(core_win[b] || slv_win[b] || next_win[b] || wb_go[b] || scrub_go[b])));
  end
`endif

endmodule
