// od_dbg_check_hpm_user: injected accesses to every event counter while the program is halted
// in user mode, on dbg_hpm_user.S (+dbg_check=hpm_user), from the debug-unit chapter
// ("Instruction injection": an injected CSR access is checked at machine privilege, every
// CSR included). At meeting point 1 (in user mode) the debugger writes mcountinhibit with the
// inhibit bits of every event counter (so that they hold their values), then for each K of
// the configuration (3..10 in npu-control, 3..6 in sensor-hub) mhpmeventK, mhpmcounterK and
// mhpmcounterKh, each with its own value, and reads every one back: no access may end with
// PSLVERR and each must read what was written (the event select is WARL over the defined
// events, all of which are written here). Each write is told to the reference model (which
// predicts mcountinhibit and the event selects). The program checks the same values after
// the resume, back in machine mode.
class od_dbg_check_hpm_user extends od_dbg_check_base;
  int unsigned ncounters;

  function new(od_env env, int config_sel);
    super.new(env, "hpm_user");
    ncounters = (config_sel == 1) ? 4 : 8;
  endfunction

  // The values the program expects too (dbg_hpm_user.S).
  static function logic [31:0] event_of(int unsigned k);
    return 32'(k - 2);  // events 1 .. 8: each defined (OD_HPM_NUM_EVENTS = 15)
  endfunction
  static function logic [31:0] count_of(int unsigned k);
    return 32'h5A00_0000 | (32'(k) << 8) | 32'h33;
  endfunction
  static function logic [31:0] counth_of(int unsigned k);
    return 32'h0000_0100 | 32'(k);
  endfunction

  virtual task body();
    logic [31:0] v;
    logic [31:0] inhibit;
    sync(1);
    reg_read(SpCsr, 32'h300, v);
    check("halted in user mode: mstatus.MPP", {30'h0, v[12:11]}, 32'h0);
    // every event counter inhibited; mcycle and minstret keep counting
    inhibit = '0;
    for (int unsigned k = 3; k < 3 + ncounters; k++) inhibit |= 32'(1) << k;
    csr_write("mcountinhibit", 32'h320, inhibit);
    reg_check("mcountinhibit", SpCsr, 32'h320, inhibit);
    for (int unsigned k = 3; k < 3 + ncounters; k++) begin
      csr_write($sformatf("mhpmevent%0d", k), 32'h320 + k, event_of(k));
      csr_write($sformatf("mhpmcounter%0d", k), 32'hB00 + k, count_of(k));
      csr_write($sformatf("mhpmcounter%0dh", k), 32'hB80 + k, counth_of(k));
    end
    for (int unsigned k = 3; k < 3 + ncounters; k++) begin
      reg_check($sformatf("mhpmevent%0d", k), SpCsr, 32'h320 + k, event_of(k));
      reg_check($sformatf("mhpmcounter%0d", k), SpCsr, 32'hB00 + k, count_of(k));
      reg_check($sformatf("mhpmcounter%0dh", k), SpCsr, 32'hB80 + k, counth_of(k));
    end
    resume();
  endtask
endclass
