// od_pmp_tb: unit testbench of physical memory protection (od_pmp), self-checking in every
// cycle against od_pmp_model, which is written from the RISC-V privileged architecture.
//
// Each cycle (inputs at the falling edge, checks 1 ns later, CSR writes at the rising edge): a CSR
// access at a random address with a random write (od_pmp_stim), a random privilege (M or U), a
// fetch line, a load and a store. Checked every cycle: csr_hit_o and csr_rdata_o; each fetch fault
// bit against the model's 4-byte X access of that half of the line; the load and store faults
// against the model's R and W accesses of the access bytes, except that a store crossing a 4-byte
// boundary and a load crossing into the next 8-byte row must fault (the unit's documented rule; a
// load crossing a 4-byte boundary within its row is checked against the model's access of all its
// bytes). Epochs: a reset (under traffic: inputs keep changing while it is held), a burst of CSR
// writes, then mixed traffic; the lock probability rises from epoch to epoch, so later epochs run
// with many locked regions and writes to them. Plusargs: +CYCLES=n total cycles (default 120000),
// +seed=n. Parameter CfgSel: 0 npu-control, 1 sensor-hub. Prints "pmp: N checks, M mismatches" and
// a coverage summary; fails on a mismatch, on too few checks, or when a stimulus class (locked
// writes, reserved writes, each mode deciding an access, partial matches, U no-match faults) was
// never exercised.
`timescale 1ns / 1ps
module od_pmp_tb
  import od_pkg::*;
  import od_pmp_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam int unsigned NumRegions = Cfg.pmp_regions;
  localparam int unsigned IfGrains = FETCH_BYTES / 4;
  localparam longint unsigned MinChecks = 300000;

  logic                clk;
  logic                rst_n;
  logic [11:0]         csr_addr;
  logic                csr_we;
  logic [31:0]         csr_wdata;
  logic [31:0]         csr_rdata;
  logic                csr_hit;
  od_priv_e            priv;
  logic [31:0]         if_addr;
  logic [IfGrains-1:0] if_fault;
  logic [31:0]         ld_addr;
  od_mem_size_e        ld_size;
  logic                ld_fault;
  od_priv_e            ls_priv;
  logic [31:0]         ld2_addr;
  logic                ld2_fault;
  logic [31:0]         st_addr;
  od_mem_size_e        st_size;
  logic                st_fault;

  od_pmp #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .csr_addr_i  (csr_addr),
    .csr_we_i    (csr_we),
    .csr_wdata_i (csr_wdata),
    .csr_rdata_o (csr_rdata),
    .csr_hit_o   (csr_hit),
    .priv_i      (priv),
    .ls_priv_i   (ls_priv),
    .ld2_addr_i  (ld2_addr),
    .ld2_fault_o (ld2_fault),
    .if_addr_i   (if_addr),
    .if_fault_o  (if_fault),
    .ld_addr_i   (ld_addr),
    .ld_size_i   (ld_size),
    .ld_fault_o  (ld_fault),
    .st_addr_i   (st_addr),
    .st_size_i   (st_size),
    .st_fault_o  (st_fault)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  od_pmp_model     m;
  od_pmp_stim      stim;
  longint unsigned checks;
  longint unsigned mismatches;
  // coverage of the decisions: [mode of the deciding entry][allowed], no-match U faults,
  // partial matches, locked entries deciding an M access
  longint unsigned n_decide [4][2];
  longint unsigned n_nomatch_u;
  longint unsigned n_nomatch_m;
  longint unsigned n_partial;
  longint unsigned n_locked_m;
  longint unsigned n_cross;
  longint unsigned n_row_cross[2];  // loads crossing a granule within the row: denied, allowed
  longint unsigned coverage_gaps;

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      mismatches++;
      if (mismatches <= 20) begin
        $display("[%0t] MISMATCH %s: got %0h expected %0h (%s)", $time, what, got, exp,
                 priv.name());
      end
      if (mismatches == 1) dump_state();
    end
  endtask

  // The model's entries, for the first mismatch.
  function automatic void dump_state();
    for (int unsigned i = 0; i < NumRegions; i++) begin
      longint unsigned lo;
      longint unsigned hi;
      m.bounds(i, lo, hi);
      $display("  entry %0d: cfg %02h addr %08h bytes [%0h, %0h)", i, m.cfg[i], m.addr[i], lo, hi);
    end
  endfunction

  // Expected fault of one access, with the coverage bookkeeping.
  function automatic bit expect_fault(bit [31:0] a, int unsigned nbytes, od_pmp_model::acc_e kind,
                                      bit priv_m);
    int who;
    bit partial;
    bit ok;
    ok = m.access_ok(a, nbytes, kind, priv_m, who, partial);
    if (who >= 0) begin
      int unsigned md;
      md = 32'(m.mode(who));
      n_decide[md][ok] = n_decide[md][ok] + 1;
      if (priv_m && m.locked(who)) n_locked_m++;
    end else if (priv_m) begin
      n_nomatch_m++;
    end else if (!ok) begin
      n_nomatch_u++;
    end
    if (partial) n_partial++;
    return !ok;
  endfunction

  function automatic int unsigned size_bytes(od_mem_size_e s);
    unique case (s)
      MEM_B:   return 1;
      MEM_H:   return 2;
      default: return 4;
    endcase
  endfunction

  // Accesses that cross a 4-byte boundary: a store always faults, and so does a load that
  // runs into the next 8-byte row.
  function automatic bit crosses(bit [31:0] a, od_mem_size_e s);
    return (32'(a[1:0]) + size_bytes(s)) > 4;
  endfunction

  function automatic bit crosses_row(bit [31:0] a, od_mem_size_e s);
    return (32'(a[2:0]) + size_bytes(s)) > 8;
  endfunction

  // One cycle. write_permille: probability of a CSR write; reset_hold: reset asserted.
  task automatic cycle(int unsigned write_permille, bit reset_hold);
    bit priv_m;
    bit ls_priv_m;
    bit exp_fault;
    @(negedge clk);
    if (reset_hold && rst_n) begin
      rst_n = 1'b0;
      m.reset();
    end else if (!reset_hold) begin
      rst_n = 1'b1;
    end
    csr_addr  = stim.csr_addr();
    csr_we    = ($urandom_range(0, 999) < write_permille);
    csr_wdata = stim.csr_wdata(csr_addr);
    priv      = ($urandom_range(0, 1) != 0) ? PRIV_M : PRIV_U;
    // the load and store privilege differs from the fetch privilege under mstatus.MPRV
    ls_priv   = ($urandom_range(0, 1) != 0) ? PRIV_M : PRIV_U;
    if_addr   = stim.check_addr();
    ld2_addr  = stim.check_addr() & ~32'h3;
    stim.data_access(ld_addr, ld_size);
    stim.data_access(st_addr, st_size);
    #1;
    priv_m = (priv == PRIV_M);
    ls_priv_m = (ls_priv == PRIV_M);
    check("csr_hit", 32'(csr_hit), 32'(m.hit(csr_addr)));
    check("csr_rdata", csr_rdata, m.read(csr_addr));
    for (int k = 0; k < IfGrains; k++) begin
      bit [31:0] half;
      half      = {if_addr[31:3], 3'b000} + 32'(4 * k);
      exp_fault = expect_fault(half, 4, od_pmp_model::ACC_X, priv_m);
      check($sformatf("if_fault[%0d] @%0h", k, half), 32'(if_fault[k]), 32'(exp_fault));
    end
    exp_fault = expect_fault(ld_addr, size_bytes(ld_size), od_pmp_model::ACC_R, ls_priv_m);
    if (crosses_row(ld_addr, ld_size)) begin
      exp_fault = 1'b1;
      n_cross++;
    end else if (crosses(ld_addr, ld_size)) begin
      n_row_cross[!exp_fault]++;
    end
    check($sformatf("ld_fault @%0h size %0d", ld_addr, ld_size), 32'(ld_fault), 32'(exp_fault));
    exp_fault = expect_fault(ld2_addr, 4, od_pmp_model::ACC_R, ls_priv_m);
    check($sformatf("ld2_fault @%0h", ld2_addr), 32'(ld2_fault), 32'(exp_fault));
    exp_fault = expect_fault(st_addr, size_bytes(st_size), od_pmp_model::ACC_W, ls_priv_m);
    if (crosses(st_addr, st_size)) begin
      exp_fault = 1'b1;
      n_cross++;
    end
    check($sformatf("st_fault @%0h size %0d", st_addr, st_size), 32'(st_fault), 32'(exp_fault));
    // the write lands at the next rising edge
    if (rst_n && csr_we) m.write(csr_addr, csr_wdata);
  endtask

  // Every PMP CSR and a few others read back through the port (no write).
  task automatic read_all();
    for (int a = 'h3A0; a < 'h3C4; a++) begin
      @(negedge clk);
      csr_addr = 12'(a);
      csr_we   = 1'b0;
      #1;
      check($sformatf("csr_hit %0h", a), 32'(csr_hit), 32'(m.hit(12'(a))));
      check($sformatf("csr_rdata %0h", a), csr_rdata, m.read(12'(a)));
    end
  endtask

  task automatic require(string what, longint unsigned n);
    if (n == 0) begin
      coverage_gaps++;
      $display("FAIL: stimulus never exercised: %s", what);
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned seed;
    int unsigned done;
    int unsigned epoch;
    if (CfgSel > 1) $fatal(1, "od_pmp_tb: CfgSel must be 0 or 1");
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 120000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    m = new(NumRegions);
    stim = new(m);
    checks = 0;
    mismatches = 0;
    foreach (n_decide[i, j]) n_decide[i][j] = 0;
    n_nomatch_u = 0;
    n_nomatch_m = 0;
    n_partial = 0;
    n_locked_m = 0;
    n_cross = 0;
    n_row_cross = '{0, 0};
    coverage_gaps = 0;
    rst_n = 1'b0;
    csr_addr = '0;
    csr_we = 1'b0;
    csr_wdata = '0;
    priv = PRIV_M;
    ls_priv = PRIV_M;
    ld2_addr = '0;
    if_addr = '0;
    ld_addr = '0;
    ld_size = MEM_W;
    st_addr = '0;
    st_size = MEM_W;
    repeat (3) @(posedge clk);
    done = 0;
    epoch = 0;
    while (done < cycles) begin
      int unsigned burst;
      int unsigned traffic;
      // reset under traffic
      repeat ($urandom_range(1, 3)) cycle(500, 1'b1);
      stim.lock_permille = (epoch % 4 == 0) ? 0 : 20 * (epoch % 4);
      // programming burst, then mixed traffic
      burst = $urandom_range(8, 48);
      repeat (burst) cycle(900, 1'b0);
      traffic = $urandom_range(500, 3000);
      repeat (traffic) cycle(40, 1'b0);
      read_all();
      done += burst + traffic;
      epoch++;
    end
    $display("pmp: deciding TOR/NA4/NAPOT: allowed %0d/%0d/%0d, denied %0d/%0d/%0d", n_decide[1][1],
             n_decide[2][1], n_decide[3][1], n_decide[1][0], n_decide[2][0], n_decide[3][0]);
    $display("pmp: no match U %0d, M %0d; partial %0d; locked deciding M %0d; crossing %0d",
             n_nomatch_u, n_nomatch_m, n_partial, n_locked_m, n_cross);
    $display("pmp: loads crossing a granule within the row: denied %0d, allowed %0d",
             n_row_cross[0], n_row_cross[1]);
    $display("pmp: writes to locked cfg %0d, locked addr %0d, TOR-locked addr %0d, reserved %0d",
             m.n_cfg_locked_writes, m.n_addr_locked_writes, m.n_addr_tor_locked_writes,
             m.n_reserved_writes);
    $display("pmp: %0d epochs", epoch);
    for (int i = 1; i < 4; i++) begin
      require($sformatf("mode %0d deciding an allowed access", i), n_decide[i][1]);
      require($sformatf("mode %0d deciding a denied access", i), n_decide[i][0]);
    end
    require("U access matching no region", n_nomatch_u);
    require("load crossing a granule within the row, denied", n_row_cross[0]);
    require("load crossing a granule within the row, allowed", n_row_cross[1]);
    require("M access matching no region", n_nomatch_m);
    require("access partly inside the deciding region", n_partial);
    require("M access decided by a locked region", n_locked_m);
    require("pmpcfg write to a locked byte", m.n_cfg_locked_writes);
    require("pmpaddr write to a locked entry", m.n_addr_locked_writes);
    require("pmpaddr write under a locked TOR entry", m.n_addr_tor_locked_writes);
    require("reserved R = 0, W = 1 write", m.n_reserved_writes);
    $display("pmp: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $fatal(1, "FAIL: %0d mismatches", mismatches);
    if (coverage_gaps != 0) $fatal(1, "FAIL: %0d stimulus classes not exercised", coverage_gaps);
    if (checks < MinChecks) $fatal(1, "FAIL: only %0d checks", checks);
    $display("PASS");
    $finish;
  end

endmodule
