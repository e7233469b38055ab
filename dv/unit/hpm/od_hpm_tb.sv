// od_hpm_tb: unit testbench of the event counters (od_hpm), self-checking in every cycle
// against od_hpm_model, which is written from the programmer's model.
//
// Each cycle (inputs at the falling edge, checks 1 ns before the rising edge): random events
// (each bit high with a probability drawn per epoch), a CSR access at an address of the
// counter range or next to it, a write with a random or near-wrap value, a random privilege
// and mcounteren. Checked every cycle: csr_hit_o, csr_rdata_o, csr_illegal_o and the two
// inhibit outputs; the counters are seen through the CSR reads. Epochs start with a reset
// under traffic; each then programs selects and inhibits at random. Plusargs: +CYCLES=n
// (default 200000), +seed=n. Parameter CfgSel: 0 npu-control, 1 sensor-hub. Prints
// "hpm: N checks, M mismatches"; fails on a mismatch, too few checks, or when a counter
// never carried into its high half or a write kind never happened.
`timescale 1ns / 1ps
module od_hpm_tb
  import od_pkg::*;
  import od_hpm_tb_pkg::*;
#(
  parameter int unsigned CfgSel = 0
);
  localparam od_cfg_t Cfg = (CfgSel == 0) ? OD_CFG_NPU_CONTROL : OD_CFG_SENSOR_HUB;
  localparam longint unsigned MinChecks = 100000;
  localparam int unsigned EpochCycles = 20000;

  logic                      clk;
  logic                      rst_n;
  logic [11:0]               csr_addr;
  logic                      csr_hit;
  logic [31:0]               csr_rdata;
  logic                      csr_we;
  logic [31:0]               csr_wdata;
  od_priv_e                  priv;
  logic [31:0]               mcounteren;
  logic                      csr_illegal;
  logic [HPM_NUM_EVENTS-1:0] events;
  logic                      inhibit_cycle;
  logic                      inhibit_instret;

  od_hpm #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .csr_addr_i       (csr_addr),
    .csr_hit_o        (csr_hit),
    .csr_rdata_o      (csr_rdata),
    .csr_we_i         (csr_we),
    .csr_cancel_i     (1'b0),
    .csr_wdata_i      (csr_wdata),
    .priv_i           (priv),
    .mcounteren_i     (mcounteren),
    .csr_illegal_o    (csr_illegal),
    .event_i          (events),
    .inhibit_cycle_o  (inhibit_cycle),
    .inhibit_instret_o(inhibit_instret)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  od_hpm_model     m;
  longint unsigned checks;
  longint unsigned mismatches;
  int unsigned     event_pct;  // probability of each event bit, per epoch
  int unsigned     write_pct;

  function automatic bit [11:0] random_addr();
    bit [11:0] bases[6];
    int unsigned r;
    bases = '{12'hB00, 12'hB80, 12'hC00, 12'hC80, 12'h320, 12'h300};
    r = $urandom_range(99);
    if (r < 5) return 12'h320;
    if (r < 8) return 12'($urandom);
    return bases[$urandom_range(5)] | 12'($urandom_range(31));
  endfunction

  function automatic bit [31:0] random_wdata(bit [11:0] addr);
    int unsigned r;
    r = $urandom_range(99);
    // event selects: mostly legal event numbers
    if (addr[11:5] == 7'h19 && r < 70) return 32'($urandom_range(HPM_NUM_EVENTS - 1));
    // mcountinhibit: mostly counting
    if (addr == 12'h320 && r < 60) return $urandom & $urandom & $urandom;
    // counter halves: near the wrap of the low or high half
    if (r < 50) return 32'hFFFF_FFFF - 32'($urandom_range(300));
    return $urandom;
  endfunction

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) begin
      mismatches++;
      if (mismatches <= 20) begin
        $display("hpm: MISMATCH %s at %0t: addr %03h got %08h expected %08h", what, $time,
                 csr_addr, got, exp);
      end
    end
  endtask

  task automatic drive();
    csr_addr = random_addr();
    csr_we = ($urandom_range(99) < write_pct);
    csr_wdata = random_wdata(csr_addr);
    priv = ($urandom_range(3) == 0) ? PRIV_U : PRIV_M;
    mcounteren = ($urandom_range(1) == 0) ? '1 : $urandom;
    for (int unsigned e = 0; e < HPM_NUM_EVENTS; e++) begin
      events[e] = ($urandom_range(99) < event_pct);
    end
  endtask

  initial begin
    longint unsigned cycles;
    int unsigned     seed;
    bit              user;
    int unsigned     in_epoch;
    if (CfgSel > 1) $fatal(1, "od_hpm_tb: CfgSel must be 0 or 1");
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    m = new(Cfg.hpm_counters);
    checks = 0;
    mismatches = 0;
    event_pct = 50;
    write_pct = 20;
    rst_n = 1'b0;
    drive();
    in_epoch = 0;
    for (longint unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (in_epoch == EpochCycles) in_epoch = 0;
      in_epoch++;
      if (in_epoch == 1) begin
        // a new epoch: reset under traffic for a few cycles, new event and write rates
        rst_n = 1'b0;
        m.reset();
        event_pct = $urandom_range(100);
        write_pct = $urandom_range(5, 40);
      end else if (in_epoch == 5) begin
        rst_n = 1'b1;
      end
      drive();
      #4;
      if (rst_n) begin
        user = (priv == PRIV_U);
        check("csr_hit_o", 32'(csr_hit), 32'(m.hit(csr_addr)));
        check("csr_rdata_o", csr_rdata, m.read(csr_addr));
        check("csr_illegal_o", 32'(csr_illegal), 32'(m.illegal(csr_addr, csr_we, user, mcounteren
              )));
        check("inhibit_cycle_o", 32'(inhibit_cycle), 32'(m.inhibit[0]));
        check("inhibit_instret_o", 32'(inhibit_instret), 32'(m.inhibit[2]));
      end
      @(posedge clk);
      if (rst_n) begin
        m.step(csr_addr, csr_we, csr_wdata, priv == PRIV_U, mcounteren, events);
      end
    end
    $display("hpm: %0d counters, %0d cycles, %0d increments, %0d carries into a high half",
             Cfg.hpm_counters, cycles, m.n_counted, m.n_carry);
    $display("hpm: writes: %0d low halves, %0d high halves, %0d selects, %0d mcountinhibit,",
             m.n_writes[0], m.n_writes[1], m.n_writes[2], m.n_writes[3]);
    $display("hpm: %0d writes rejected", m.n_writes[4]);
    $display("hpm: %0d checks, %0d mismatches", checks, mismatches);
    if (mismatches != 0) $fatal(1, "FAIL: %0d mismatches", mismatches);
    if (checks < MinChecks) $fatal(1, "FAIL: only %0d checks", checks);
    if (m.n_carry == 0) $fatal(1, "FAIL: no counter carried into its high half");
    foreach (m.n_writes[i]) begin
      if (m.n_writes[i] == 0) $fatal(1, "FAIL: write kind %0d never happened", i);
    end
    $finish;
  end
endmodule
