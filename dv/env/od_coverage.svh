// od_coverage: functional coverage of the test plan's programmer's-model points.
//
// Sampled by the retirement monitor: instruction class per slot, the classes of the two
// instructions retiring together (dual-issue pairs), cycles without retirement (stall
// lengths), and traps by the class of the trapping instruction. Read the results from the
// simulator's coverage data file.
class od_coverage;
  int cls_v;
  int slot_v;
  int cls0_v;
  int cls1_v;
  int retired_v;
  int stall_len_v;
  int trap_cls_v;
  int stall_run;

  covergroup cg_insn;
    cp_cls: coverpoint cls_v {bins cls[] = {[0 : 15]};}
    cp_slot: coverpoint slot_v {bins slot[] = {0, 1};}
    x_cls_slot: cross cp_cls, cp_slot;
  endgroup

  covergroup cg_pair;
    cp_cls0: coverpoint cls0_v {bins cls[] = {[0 : 15]};}
    cp_cls1: coverpoint cls1_v {bins cls[] = {[0 : 15]};}
    x_pair: cross cp_cls0, cp_cls1;
  endgroup

  covergroup cg_cycle;
    cp_retired: coverpoint retired_v {bins none = {0}; bins one = {1}; bins two = {2};}
  endgroup

  covergroup cg_stall;
    cp_len: coverpoint stall_len_v {
      bins one = {1};
      bins two = {2};
      bins three = {3};
      bins mid_run = {[4 : 33]};
      bins div = {34};
      bins long_run = {[35 : $]};
    }
  endgroup

  covergroup cg_trap;
    cp_cls: coverpoint trap_cls_v {bins cls[] = {[0 : 15]};}
  endgroup

  function new();
    cg_insn = new();
    cg_pair = new();
    cg_cycle = new();
    cg_stall = new();
    cg_trap = new();
    stall_run = 0;
  endfunction

  function void sample_insn(od_rvfi_txn t);
    cls_v = int'(t.cls());
    slot_v = int'(t.slot);
    cg_insn.sample();
    if (t.rvfi.trap) begin
      trap_cls_v = cls_v;
      cg_trap.sample();
    end
  endfunction

  // Once per cycle after reset, with the instructions that retired in it (null if none).
  function void sample_cycle(od_rvfi_txn t0, od_rvfi_txn t1);
    retired_v = int'(t0 != null) + int'(t1 != null);
    cg_cycle.sample();
    if (t0 != null && t1 != null) begin
      cls0_v = int'(t0.cls());
      cls1_v = int'(t1.cls());
      cg_pair.sample();
    end
    if (retired_v == 0) begin
      stall_run++;
    end else if (stall_run != 0) begin
      stall_len_v = stall_run;
      cg_stall.sample();
      stall_run = 0;
    end
  endfunction
endclass
