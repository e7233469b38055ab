// od_tcm_tb: unit testbench of the TCM's SECDED ECC (od_tcm with Cfg.tcm_ecc = 1), against
// an identical TCM with ECC off (the reference: the TCM of the shipped configurations) and
// od_tcm_tb_secded, an independent model of the code written from the TCM page.
//
// Both TCMs take the same port traffic every cycle. Phases: (1) initialization from random
// RAM contents: the slave is refused while the engine runs, done after the specified count,
// then every word read on the core, second and slave ports with no error reported; (2) for
// every read port (core, second, slave, core merge, slave merge, scrubber) and every bit of
// both lanes (32 data, 7 check): a single-bit error planted by the RAM backdoor is reported
// with its lane, syndrome and address, corrected (slave data, merges), written back,
// counted and recorded as first failure; (3) double-bit errors (every adjacent pair and
// random pairs) on every port: reported, never written back, SLVERR without data on the
// slave, a merge's touched lane refused; (4) injection through ecc_ctrl_i into a core, slave
// and merge write of every data and check bit, once only; (5) random core, second-port and
// slave traffic over planted single-bit errors with the scrubber running: every grant,
// refusal and response flag equal to the reference in every cycle, slave data equal,
// and after the scrubber's passes both memories equal with valid check bits everywhere.
// Parameter CfgSel: 0 npu-control, 1 sensor-hub (X DTCM size). Plusargs: +seed=n,
// +TRAFFIC=n cycles of phase 5 (default 30000). Prints "tcm: N checks, M mismatches".
`timescale 1ns / 1ps
module od_tcm_tb
  import od_pkg::*;
  import od_tcm_ecc_pkg::*;
  import od_tcm_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  function automatic od_cfg_t cfg_with_ecc(od_cfg_t cfg, int unsigned ecc);
    cfg.tcm_ecc = ecc;
    return cfg;
  endfunction

  localparam od_cfg_t CfgBase = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam od_cfg_t CfgDut = cfg_with_ecc(CfgBase, 1);
  localparam od_cfg_t CfgRef = cfg_with_ecc(CfgBase, 0);
  localparam logic [31:0] Base = CfgBase.xdtcm_base;
  localparam int unsigned Bytes = CfgBase.xdtcm_bytes;
  localparam int unsigned Banks = CfgBase.tcm_banks;
  localparam int unsigned Words = Bytes / 8;
  localparam int unsigned BankWords = Words / Banks;

  typedef od_tcm_tb_secded code_t;

  logic             clk;
  logic             rst_n;
  od_tcm_req_t      core_req;
  od_tcm_req_t      next_req;
  od_tcm_req_t      slv_req;
  logic [Banks-1:0] claim;
  od_tcm_ecc_ctrl_t ctrl;
  od_tcm_rsp_t      d_core_rsp;
  od_tcm_rsp_t      d_next_rsp;
  od_tcm_rsp_t      d_slv_rsp;
  logic [Banks-1:0] d_refuse;
  od_tcm_ecc_out_t  d_ecc;
  od_tcm_rsp_t      r_core_rsp;
  od_tcm_rsp_t      r_next_rsp;
  od_tcm_rsp_t      r_slv_rsp;
  logic [Banks-1:0] r_refuse;
  od_tcm_ecc_out_t  r_ecc;

  od_tcm #(
    .Cfg  (CfgDut),
    .Base (Base),
    .Bytes(Bytes)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .core_req_i     (core_req),
    .core_rsp_o     (d_core_rsp),
    .core_claim_i   (claim),
    .core_refuse_o  (d_refuse),
    .core_next_req_i(next_req),
    .core_next_rsp_o(d_next_rsp),
    .slv_req_i      (slv_req),
    .slv_rsp_o      (d_slv_rsp),
    .ecc_ctrl_i     (ctrl),
    .ecc_o          (d_ecc)
  );

  od_tcm #(
    .Cfg  (CfgRef),
    .Base (Base),
    .Bytes(Bytes)
  ) u_ref (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .core_req_i     (core_req),
    .core_rsp_o     (r_core_rsp),
    .core_claim_i   (claim),
    .core_refuse_o  (r_refuse),
    .core_next_req_i(next_req),
    .core_next_rsp_o(r_next_rsp),
    .slv_req_i      (slv_req),
    .slv_rsp_o      (r_slv_rsp),
    .ecc_ctrl_i     ('0),
    .ecc_o          (r_ecc)
  );

  if (Banks != 2) begin : gen_banks_check
    $fatal(1, "od_tcm_tb: the backdoor is written for two banks");
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint unsigned checks = 0;
  longint unsigned mismatches = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      mismatches++;
      if (mismatches <= 20) $display("MISMATCH at %0t: %s", $time, what);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // RAM backdoor (behavioural model): TCM word i is bank i % 2, bank word i / 2
  // ------------------------------------------------------------------------------------------
  function automatic void bd_read(bit dut, int unsigned i, output bit [63:0] data,
                                  output bit [13:0] check_bits);
    int unsigned w = i / Banks;
    if (dut) begin
      if (i % Banks == 0) begin
        data = u_dut.gen_bank[0].u_ram.mem_q[w];
        check_bits = u_dut.gen_bank[0].u_ram.check_q[w];
      end else begin
        data = u_dut.gen_bank[1].u_ram.mem_q[w];
        check_bits = u_dut.gen_bank[1].u_ram.check_q[w];
      end
    end else begin
      check_bits = '0;
      if (i % Banks == 0) data = u_ref.gen_bank[0].u_ram.mem_q[w];
      else data = u_ref.gen_bank[1].u_ram.mem_q[w];
    end
  endfunction

  function automatic void bd_write(bit dut, int unsigned i, bit [63:0] data, bit [13:0] check_bits);
    int unsigned w = i / Banks;
    if (dut) begin
      if (i % Banks == 0) begin
        u_dut.gen_bank[0].u_ram.mem_q[w] = data;
        u_dut.gen_bank[0].u_ram.check_q[w] = check_bits;
      end else begin
        u_dut.gen_bank[1].u_ram.mem_q[w] = data;
        u_dut.gen_bank[1].u_ram.check_q[w] = check_bits;
      end
    end else begin
      if (i % Banks == 0) u_ref.gen_bank[0].u_ram.mem_q[w] = data;
      else u_ref.gen_bank[1].u_ram.mem_q[w] = data;
    end
  endfunction

  function automatic bit [13:0] enc64(bit [63:0] data);
    return {code_t::encode(data[63:32]), code_t::encode(data[31:0])};
  endfunction

  // Both TCMs hold data at word i, the ECC TCM with valid check bits.
  function automatic void put_word(int unsigned i, bit [63:0] data);
    bd_write(1, i, data, enc64(data));
    bd_write(0, i, data, '0);
  endfunction

  // Flip code-word bit k (0-31 data, 32-38 check) of lane l of word i in the ECC TCM.
  function automatic void flip_bit(int unsigned i, int unsigned l, int unsigned k);
    bit [63:0] data;
    bit [13:0] cb;
    bd_read(1, i, data, cb);
    if (k < 32) data[l*32+k] = ~data[l*32+k];
    else cb[l*7+k-32] = ~cb[l*7+k-32];
    bd_write(1, i, data, cb);
  endfunction

  // The ECC TCM's word i is the reference's with valid check bits.
  function automatic bit word_clean(int unsigned i);
    bit [63:0] d;
    bit [63:0] r;
    bit [13:0] cb;
    bit [13:0] unused;
    bd_read(1, i, d, cb);
    bd_read(0, i, r, unused);
    return (d == r) && (cb == enc64(r));
  endfunction

  function automatic logic [31:0] addr_of(int unsigned i);
    return Base + 32'(i * 8);
  endfunction

  function automatic logic [Banks-1:0] bank_of(int unsigned i);
    return Banks'(1 << (i % Banks));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Port operations (inputs change at the falling edge)
  // ------------------------------------------------------------------------------------------
  task automatic idle(int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      core_req = '0;
      next_req = '0;
      slv_req = '0;
      claim = '0;
      ctrl.clear = 1'b0;
      ctrl.inj_arm = 1'b0;
    end
  endtask

  task automatic clear_status();
    @(negedge clk);
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
  endtask

  // Core port access to word i: waits for a cycle the bank is not refused. Returns the read
  // data and the error indication of the core port two cycles after the grant.
  task automatic core_access(int unsigned i, bit we, bit [63:0] wdata, bit [7:0] be,
                             output bit [63:0] rdata, output od_tcm_ecc_err_t err);
    @(negedge clk);
    while ((d_refuse & bank_of(i)) != '0) @(negedge clk);
    core_req = '{req: 1'b1, we: we, addr: addr_of(i), wdata: wdata, be: be};
    claim = bank_of(i);
    #1 check(d_core_rsp.gnt, "core request granted");
    @(negedge clk);
    core_req = '0;
    claim = '0;
    rdata = d_core_rsp.rdata;
    if (!we) check(d_core_rsp.rvalid && !d_core_rsp.err, "core read answered");
    @(negedge clk);
    err = d_ecc.core;
  endtask

  task automatic next_read(int unsigned i, output bit [63:0] rdata, output od_tcm_ecc_err_t err);
    @(negedge clk);
    while (d_refuse != '0) @(negedge clk);
    next_req = '{req: 1'b1, we: 1'b0, addr: addr_of(i), wdata: '0, be: '1};
    claim = '1;
    #1 check(d_next_rsp.gnt, "second-port read granted");
    @(negedge clk);
    next_req = '0;
    claim = '0;
    check(d_next_rsp.rvalid, "second-port read answered");
    rdata = d_next_rsp.rdata;
    @(negedge clk);
    err = d_ecc.next;
  endtask

  // Slave access: the request is held until granted.
  task automatic slv_access(int unsigned i, bit we, bit [63:0] wdata, bit [7:0] be,
                            output bit [63:0] rdata, output bit rerr, output od_tcm_ecc_err_t err);
    @(negedge clk);
    slv_req = '{req: 1'b1, we: we, addr: addr_of(i), wdata: wdata, be: be};
    #1;
    while (!d_slv_rsp.gnt) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    slv_req = '0;
    rdata = d_slv_rsp.rdata;
    rerr = d_slv_rsp.err;
    if (!we) check(d_slv_rsp.rvalid, "slave read answered");
    @(negedge clk);
    err = d_ecc.slv;
  endtask

  // Read ports of the tests: core, second, slave, core merge, slave merge, scrubber.
  localparam int unsigned PortCore = 0;
  localparam int unsigned PortNext = 1;
  localparam int unsigned PortSlv = 2;
  localparam int unsigned PortCoreMerge = 3;
  localparam int unsigned PortSlvMerge = 4;
  localparam int unsigned PortScrub = 5;
  localparam int unsigned NumPorts = 6;

  // One read of word i on port p (a merge writes a random byte of lane lt); the scrubber
  // must be running with its next read two words before i.
  task automatic port_op(int unsigned p, int unsigned i, int unsigned lt, output bit [63:0] rdata,
                         output bit rerr, output od_tcm_ecc_err_t err);
    bit [7:0] be = 8'(1 << (lt * 4 + $urandom_range(3)));
    bit [63:0] wdata = {$urandom, $urandom};
    int unsigned wait_cycles = 0;
    rdata = '0;
    rerr = 1'b0;
    err = '0;
    case (p)
      PortCore: core_access(i, 1'b0, '0, '0, rdata, err);
      PortNext: next_read(i, rdata, err);
      PortSlv: slv_access(i, 1'b0, '0, '0, rdata, rerr, err);
      PortCoreMerge: core_access(i, 1'b1, wdata, be, rdata, err);
      PortSlvMerge: slv_access(i, 1'b1, wdata, be, rdata, rerr, err);
      default: begin
        while (d_ecc.stat.scrub_addr != addr_of(
            (i + 1) % Words
        ) && wait_cycles < 100) begin
          @(negedge clk);
          wait_cycles++;
        end
        check(wait_cycles < 100, "scrubber reached the word");
      end
    endcase
  endtask

  task automatic set_scrub(int unsigned interval);
    @(negedge clk);
    ctrl.scrub_interval = ECC_INTERVAL_W'(interval);
  endtask

  // Word of a test on port p: for the scrubber two words ahead of its next read.
  function automatic int unsigned test_word(int unsigned p);
    if (p == PortScrub) return ((d_ecc.stat.scrub_addr - Base) / 8 + 2) % Words;
    return $urandom_range(Words - 1);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Cycle-by-cycle comparison with the reference TCM
  // ------------------------------------------------------------------------------------------
  bit cmp_grants = 1'b0;  // grants, refusals, response flags
  bit cmp_data = 1'b0;  // response data (traffic phase)

  always @(negedge clk) begin
    #2;
    if (rst_n && cmp_grants) begin
      check(d_core_rsp.gnt == r_core_rsp.gnt, "core gnt equals the reference");
      check(d_next_rsp.gnt == r_next_rsp.gnt, "second-port gnt equals the reference");
      check(d_slv_rsp.gnt == r_slv_rsp.gnt, "slave gnt equals the reference");
      check(d_refuse == r_refuse, "core_refuse_o equals the reference");
      check(d_core_rsp.rvalid == r_core_rsp.rvalid, "core rvalid equals the reference");
      check(d_next_rsp.rvalid == r_next_rsp.rvalid, "second rvalid equals the reference");
      check(d_slv_rsp.rvalid == r_slv_rsp.rvalid, "slave rvalid equals the reference");
      check(d_core_rsp.err == r_core_rsp.err, "core err equals the reference");
    end
    if (rst_n && cmp_data) begin
      // planted errors are single-bit: raw core data differs in at most one bit
      check($countones(d_core_rsp.rdata ^ r_core_rsp.rdata) <= 1, "core data, one bit at most");
      check($countones(d_next_rsp.rdata ^ r_next_rsp.rdata) <= 1, "second data, one bit at most");
      check(d_slv_rsp.rdata == r_slv_rsp.rdata, "slave data corrected");
      check(d_slv_rsp.err == r_slv_rsp.err, "slave err equals the reference");
    end
  end

  `include "od_tcm_tb_init_test.svh"
  `include "od_tcm_tb_single_test.svh"
  `include "od_tcm_tb_double_test.svh"
  `include "od_tcm_tb_inject_test.svh"
  `include "od_tcm_tb_traffic_test.svh"
  `include "od_tcm_tb_main.svh"

endmodule
