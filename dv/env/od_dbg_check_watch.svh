// od_dbg_check_watch: watchpoints on dbg_watch.S (+dbg_check=watch), from the debug-unit
// chapter: WP_ADDR bits [31:2] compared except those set in WP_MASK, WP_CTRL [0] EN, [1] LOAD,
// [2] STORE; the halt after the matching access retires with cause watchpoint, the lowest
// matching number as the index and the halted pc the next instruction; both words of a dual
// X/Y load compared; Cfg.dbg_watchpoints watchpoints (2 in npu-control, 1 in sensor-hub: a
// WP_ADDR beyond them answers PSLVERR). Expected values: the program's labels wp_after_N and
// constants.
class od_dbg_check_watch extends od_dbg_check_base;
  int unsigned nwp;

  function new(od_env env, int config_sel);
    super.new(env, "watch");
    nwp = (config_sel == 1) ? 1 : 2;
  endfunction

  // Resumes and expects the watchpoint halt of scenario n (index k) at wp_after_n.
  task expect_watch(input int unsigned n, input int unsigned k);
    logic [31:0] dpc;
    string what;
    what = $sformatf("watchpoint scenario %0d", n);
    resume();
    wait_halt(what, CauseWatchpoint, k, dpc);
    check({what, ": DBG_DPC at the next instruction"}, dpc, sym($sformatf("wp_after_%0d", n)));
  endtask

  task gpr(input string what, input int unsigned r, input logic [31:0] want);
    reg_check($sformatf("%s: x%0d", what, r), SpGpr, r, want);
  endtask

  virtual task body();
    int unsigned wx0;
    int unsigned wblk;
    int unsigned wy0;
    int unsigned wpx;
    int unsigned hi;
    logic [31:0] v;
    wx0 = sym("wx0");
    wblk = sym("wblk");
    wy0 = sym("wy0");
    wpx = sym("wpx");
    hi = nwp - 1;

    // 1: the X DTCM load, the last watchpoint; a0 loaded, the next ADDI (a2) not executed.
    sync(1);
    for (int unsigned k = 0; k < nwp; k++) begin
      rd(A_WP_ADDR0 + 16'(8 * k + 4), v);
      check($sformatf("WP_CTRL[%0d] at reset", k), v, 32'h0);
    end
    wr(A_WP_ADDR0 + 16'(8 * nwp), wx0, 1'b1);  // a watchpoint not configured
    clear_err();
    set_watch(hi, wx0, 32'h0, 2'b01);
    rd(A_WP_ADDR0 + 16'(8 * hi), v);
    check("WP_ADDR read back", v, wx0);
    rd(A_WP_ADDR0 + 16'(8 * hi + 4), v);
    check("WP_CTRL read back", v, 32'h3);
    expect_watch(1, hi);
    gpr("X load", 10, word(wx0));
    gpr("X load: the next instruction", 12, 32'h0);
    set_watch(hi, 32'h0, 32'h0, 2'b00);
    resume();

    // 2: the X word of PLXY (LOAD), after a store to that word (no halt).
    sync(2);
    set_watch(0, wpx, 32'h0, 2'b01);
    expect_watch(2, 0);
    gpr("PLXY X watched: X word", 10, 32'h3333_C0DE);
    gpr("PLXY X watched: Y word", 11, word(wy0));
    set_watch(0, 32'h0, 32'h0, 2'b00);
    resume();

    // 3: the Y word of PLXY (LOAD and STORE), the last watchpoint.
    sync(3);
    set_watch(hi, wy0, 32'h0, 2'b11);
    expect_watch(3, hi);
    gpr("PLXY Y watched: X word", 12, 32'h3333_C0DE);
    gpr("PLXY Y watched: Y word", 13, word(wy0));
    gpr("PLXY Y watched: the next instruction", 22, 32'h0);
    set_watch(hi, 32'h0, 32'h0, 2'b00);
    resume();

    // 4: a store (STORE), after a load of the word (no halt); the store is in memory.
    sync(4);
    set_watch(0, wblk, 32'h0, 2'b10);
    expect_watch(4, 0);
    gpr("store watched: the earlier load", 14, 32'h0);
    mem_read(wblk, v);
    check("store watched: memory", v, 32'h5A5A_0004);
    set_watch(0, 32'h0, 32'h0, 2'b00);
    resume();

    // 5: WP_ADDR differs from the store address in bits 5:4, which WP_MASK leaves out; the
    // stores to wblk + 0x40 (bit 6) and wblk + 4 (bit 2) come first and do not match.
    sync(5);
    set_watch(hi, wblk ^ 32'h30, 32'h30, 2'b10);
    rd(A_WP_MASK0 + 16'(4 * hi), v);
    check("WP_MASK read back", v, 32'h30);
    expect_watch(5, hi);
    mem_read(wblk + 32'h20, v);
    check("masked store: memory", v, 32'h5A5A_0005);
    mem_read(wblk + 32'h40, v);
    check("masked store: the earlier store, bit 6", v, 32'h5A5A_0005);
    set_watch(hi, 32'h0, 32'h0, 2'b00);
    resume();

    // 6: a byte load of byte 2 of the word (address bits [1:0] are never compared), after a
    // store to it (LOAD only: no halt).
    sync(6);
    set_watch(0, wblk + 32'h8, 32'h0, 2'b01);
    expect_watch(6, 0);
    gpr("byte load watched", 15, 32'h5A);
    set_watch(0, 32'h0, 32'h0, 2'b00);
    resume();

    // 7: a halfword load that every watchpoint matches (the last one through a mask): the
    // index is 0, the lowest.
    sync(7);
    for (int unsigned k = 0; k < nwp; k++) begin
      set_watch(k, (k == 0) ? wx0 + 32'h4 : wx0 + 32'h4 ^ 32'h100, (k == 0) ? 32'h0 : 32'h100,
                2'b11);
    end
    expect_watch(7, 0);
    gpr("halfword load watched", 16, 32'h1111);
    gpr("halfword load watched: the next instruction", 23, 32'h0);
    for (int unsigned k = 0; k < nwp; k++) set_watch(k, 32'h0, 32'h0, 2'b00);
    resume();

    // The last meeting point: no watchpoint left, the program runs its checks to the end.
    sync(8);
    resume();
  endtask
endclass
