// od_dbg_check_tcm: debugger TCM accesses under AXI slave traffic into the same bank, on
// dbg_tcm.S (+dbg_check=tcm, with +axi_traffic=both,+axi_traffic_bank=0), from the debug-unit
// chapter: a DBG_ACMD memory access takes 5 to 8 debug cycles per APB transfer (setup phase
// included) plus the core's time, which for a TCM is the grant, after at most one AXI beat of
// the round-robin arbiter (the core is halted), and the response one cycle after it: at most
// Bound = 9 debug cycles. Writes and reads of words of bank 0 of the X and the Y DTCM (both
// words of the 64-bit row), each timed in debug cycles against a DBG_ID read (2 cycles, no
// wait state); the read data must be the word written; the AXI slave's traffic must have
// completed bursts during the accesses. The dbg_axi_mem test times debugger TCM reads of the X
// DTCM under the same traffic; this adds writes, the Y DTCM and the per-access bound in debug
// cycles.
class od_dbg_check_tcm extends od_dbg_check_base;
  localparam int unsigned Bound = 9;  // debug cycles
  localparam int unsigned Rounds = 16;
  localparam longint DbgCyclePs = 10_000;

  longint t_id;

  function new(od_env env);
    super.new(env, "tcm");
  endfunction

  // One transfer started on a debug clock edge; its length in debug cycles, from a DBG_ID read
  // taken as 2.
  task timed(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
             output logic [31:0] rdata, output bit err, output int unsigned cycles);
    longint t0;
    @(env.apb.vif.cb);
    t0 = $time;
    env.apb.transfer(write, addr, wdata, rdata, err);
    cycles = 2 + int'(($time - t0 - t_id) / DbgCyclePs);
  endtask

  virtual task body();
    logic [31:0] v;
    logic [31:0] addr;
    logic [31:0] data;
    bit err;
    int unsigned cyc;
    int unsigned worst;
    int unsigned bursts0;
    int unsigned base[2];
    base[0] = sym("tcm_x");
    base[1] = sym("tcm_y");
    sync(1);
    begin
      longint t0;
      @(env.apb.vif.cb);
      t0 = $time;
      env.apb.read(A_ID, v, err);
      t_id = $time - t0;
    end
    worst = 0;
    bursts0 = env.axi_mst.bursts_done;
    for (int unsigned r = 0; r < Rounds; r++) begin
      for (int unsigned m = 0; m < 2; m++) begin
        for (int unsigned w = 0; w < 2; w++) begin
          addr = base[m] + 4 * w;
          data = (m == 0 ? 32'hD000_0000 : 32'hE000_0000) | (32'(w) << 24) | r;
          wr(A_AADDR, addr);
          wr(A_ADATA, data);
          timed(1'b1, A_ACMD, AcmdWrite | (32'(SpMem) << 16), v, err, cyc);
          check_true($sformatf("write %08x: PSLVERR", addr), !err);
          if (cyc > worst) worst = cyc;
          check_true($sformatf("write %08x took %0d debug cycles (bound %0d)", addr, cyc, Bound),
                     cyc <= Bound);
          od_model_write_mem(addr, data);
          timed(1'b1, A_ACMD, 32'(SpMem) << 16, v, err, cyc);
          check_true($sformatf("read %08x: PSLVERR", addr), !err);
          if (cyc > worst) worst = cyc;
          check_true($sformatf("read %08x took %0d debug cycles (bound %0d)", addr, cyc, Bound),
                     cyc <= Bound);
          rd(A_ADATA, v);
          check($sformatf("read %08x", addr), v, data);
        end
      end
    end
    $display("[dbg_check tcm] %0d accesses, at most %0d debug cycles (bound %0d), %0d AXI bursts",
             Rounds * 8, worst, Bound, env.axi_mst.bursts_done - bursts0);
    check_true("no AXI slave traffic during the accesses", env.axi_mst.bursts_done - bursts0 >= 8);
    resume();
  endtask
endclass
