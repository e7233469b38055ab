// od_dbg_check_pprot: APB protection on dbg_pprot.S (+dbg_check=pprot), from the debug-unit
// chapter ("Protection" and "Timing"): every register except DBG_ID, DBG_STATUS and DBG_COUNT
// takes only a secure, privileged access; a read or write with PPROT[1] = 1 or PPROT[0] = 0
// answers PSLVERR in the first access cycle (the 2-cycle transfer of an access that fails in
// the debug domain), changes nothing and sets DBG_STATUS.ERR; PPROT[2] is not checked; DBG_ID
// (0x4F44_0003, register map version 3), DBG_STATUS (the ERR-clearing write included) and
// DBG_COUNT take any PPROT. Uses the APB agent's pprot setting.
class od_dbg_check_pprot extends od_dbg_check_base;
  localparam logic [31:0] IdValue = 32'h4F44_0003;
  localparam logic [2:0] Secure = 3'b001;

  longint t_ok;  // time of a DBG_ID read, the reference 2-cycle transfer

  function new(od_env env);
    super.new(env, "pprot");
  endfunction

  static function bit refused(logic [2:0] prot);
    return prot[1] || !prot[0];
  endfunction

  // One transfer with PPROT prot, started on a debug clock edge; returns PSLVERR, the read
  // data and the transfer's time.
  task xfer(input logic [2:0] prot, input bit write, input logic [15:0] addr,
            input logic [31:0] wdata, output logic [31:0] rdata, output bit err, output longint t);
    longint t0;
    @(env.apb.vif.cb);
    env.apb.pprot = prot;
    t0 = $time;
    env.apb.transfer(write, addr, wdata, rdata, err);
    t = $time - t0;
    env.apb.pprot = Secure;
  endtask

  // A refused access: PSLVERR without a wait state, ERR set; cleared by a DBG_STATUS write
  // with the same PPROT (allowed with any).
  task refused_access(input logic [2:0] prot, input bit write, input logic [15:0] addr,
                      input logic [31:0] wdata);
    logic [31:0] v;
    bit err;
    longint t;
    string what;
    what = $sformatf("PPROT %03b %s %03x", prot, write ? "write" : "read", addr);
    xfer(prot, write, addr, wdata, v, err, t);
    check_true({what, ": no PSLVERR"}, err);
    check_true($sformatf("%s: %0d ps, a transfer without a wait state takes %0d", what, t, t_ok),
               t == t_ok);
    rd(A_STATUS, v);
    check({what, ": DBG_STATUS.ERR"}, v & StatusErr, StatusErr);
    xfer(prot, 1'b1, A_STATUS, StatusErr, v, err, t);
    check_true({what, ": the ERR-clearing DBG_STATUS write refused"}, !err);
    rd(A_STATUS, v);
    check({what, ": DBG_STATUS.ERR after the clearing write"}, v & StatusErr, 32'h0);
  endtask

  // DBG_ID, DBG_STATUS and DBG_COUNT with every PPROT.
  task open_registers(input string phase);
    logic [31:0] v;
    logic [31:0] st;
    logic [31:0] cnt;
    bit err;
    longint t;
    logic [31:0] id;
    rd(A_STATUS, st);
    rd(A_COUNT, cnt);
    rd(A_ID, id);
    for (int p = 0; p < 8; p++) begin
      xfer(3'(p), 1'b0, A_ID, '0, v, err, t);
      check_true($sformatf("%s: DBG_ID with PPROT %03b refused", phase, p), !err);
      check($sformatf("%s: DBG_ID with PPROT %03b", phase, p), v, id);
      xfer(3'(p), 1'b0, A_COUNT, '0, v, err, t);
      check_true($sformatf("%s: DBG_COUNT with PPROT %03b refused", phase, p), !err);
      check($sformatf("%s: DBG_COUNT with PPROT %03b", phase, p), v, cnt);
      xfer(3'(p), 1'b0, A_STATUS, '0, v, err, t);
      check_true($sformatf("%s: DBG_STATUS with PPROT %03b refused", phase, p), !err);
      check($sformatf("%s: DBG_STATUS with PPROT %03b", phase, p), v, st);
    end
  endtask

  virtual task body();
    logic [31:0] v;
    logic [31:0] dpc;
    logic [31:0] acmd0;
    bit err;
    longint t;
    longint unsigned r0;

    sync(1);
    xfer(Secure, 1'b0, A_ID, '0, v, err, t_ok);
    $display("[dbg_check pprot] DBG_ID read: %0d ps", t_ok);
    open_registers("halted");
    rd(A_DPC, dpc);
    // known contents of the access registers
    wr(A_AADDR, 32'h8010_0000);
    wr(A_ADATA, 32'h5EC0_0001);
    wr(A_PROGBUF, 32'h0000_0013);
    wr(A_BP_ADDR0, 32'h0);
    set_watch(0, 32'h0, 32'h0, 2'b00);
    rd(A_ACMD, acmd0);
    for (int p = 0; p < 8; p++) begin
      if (!refused(3'(p))) continue;
      refused_access(3'(p), 1'b1, A_DPC, dpc + 32'd4);
      refused_access(3'(p), 1'b0, A_DPC, '0);
      refused_access(3'(p), 1'b1, A_CTRL, CtrlResume);
      refused_access(3'(p), 1'b1, A_CTRL, CtrlEbreakHalt | CtrlHaltOnReset);
      refused_access(3'(p), 1'b0, A_CTRL, '0);
      refused_access(3'(p), 1'b1, A_ACMD, 32'h0000_000A);  // a read of x10
      refused_access(3'(p), 1'b0, A_ACMD, '0);
      refused_access(3'(p), 1'b1, A_AADDR, 32'h8010_0100);
      refused_access(3'(p), 1'b1, A_ADATA, 32'hBAD0_0001);
      refused_access(3'(p), 1'b0, A_ADATA, '0);
      refused_access(3'(p), 1'b1, A_PROGBUF, 32'h0010_0073);
      refused_access(3'(p), 1'b1, A_BP_ADDR0, 32'h8000_0100);
      refused_access(3'(p), 1'b1, A_BP_ADDR0 + 16'h4, 32'h1);
      refused_access(3'(p), 1'b1, A_WP_ADDR0, 32'h8010_0000);
      refused_access(3'(p), 1'b1, A_WP_ADDR0 + 16'h4, 32'h3);
      refused_access(3'(p), 1'b1, A_WP_MASK0, 32'hFFFF_FFFF);
      refused_access(3'(p), 1'b1, A_LB_INDEX, 32'h0);
      refused_access(3'(p), 1'b0, A_LB_INDEX + 16'h4, '0);  // LB_TAG
    end
    // nothing changed
    rd(A_STATUS, v);
    check("after the refused accesses: DBG_STATUS (halted, cause request)", v, 32'h3);
    rd(A_DPC, v);
    check("after the refused accesses: DBG_DPC", v, dpc);
    rd(A_CTRL, v);
    check("after the refused accesses: DBG_CTRL", v, 32'h0);
    rd(A_ACMD, v);
    check("after the refused accesses: DBG_ACMD", v, acmd0);
    rd(A_AADDR, v);
    check("after the refused accesses: DBG_AADDR", v, 32'h8010_0000);
    rd(A_ADATA, v);
    check("after the refused accesses: DBG_ADATA", v, 32'h5EC0_0001);
    rd(A_PROGBUF, v);
    check("after the refused accesses: DBG_PROGBUF", v, 32'h0000_0013);
    rd(A_BP_ADDR0, v);
    check("after the refused accesses: BP_ADDR[0]", v, 32'h0);
    rd(A_BP_ADDR0 + 16'h4, v);
    check("after the refused accesses: BP_CTRL[0]", v, 32'h0);
    rd(A_WP_ADDR0, v);
    check("after the refused accesses: WP_ADDR[0]", v, 32'h0);
    rd(A_WP_ADDR0 + 16'h4, v);
    check("after the refused accesses: WP_CTRL[0]", v, 32'h0);
    rd(A_WP_MASK0, v);
    check("after the refused accesses: WP_MASK[0]", v, 32'h0);
    // PPROT[2] is not checked: an instruction access, secure and privileged, is taken
    xfer(3'b101, 1'b1, A_BP_ADDR0, 32'h8000_0200, v, err, t);
    check_true("PPROT 101 BP_ADDR[0] write refused", !err);
    xfer(3'b101, 1'b0, A_BP_ADDR0, '0, v, err, t);
    check_true("PPROT 101 BP_ADDR[0] read refused", !err);
    check("PPROT 101 BP_ADDR[0] read back", v, 32'h8000_0200);
    wr(A_BP_ADDR0, 32'h0);
    rd(A_STATUS, v);
    check("DBG_STATUS after the instruction accesses", v, 32'h3);

    // running: refused halt requests do not halt the core
    resume();
    repeat (20) @(env.apb.vif.cb);
    open_registers("running");
    for (int p = 0; p < 8; p++) begin
      if (!refused(3'(p))) continue;
      r0 = env.mon.retired;
      refused_access(3'(p), 1'b1, A_CTRL, CtrlHalt);
      repeat (40) @(env.apb.vif.cb);
      rd(A_STATUS, v);
      check($sformatf("PPROT %03b halt request: DBG_STATUS.HALTED", p), v & 32'h1, 32'h0);
      check_true($sformatf("PPROT %03b halt request: the core stopped retiring", p),
                 env.mon.retired > r0 + 100);
    end
    sync(2);
    // last, so that an older register map still shows the protection checks
    rd(A_ID, v);
    check("DBG_ID (register map version 3)", v, IdValue);
    resume();
  endtask
endclass
