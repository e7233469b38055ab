// od_irq_latency_meter: interrupt timing at the pins, for a program that defines the symbol
// irq_lat_go. Each retired store of the program to irq_lat_go requests a pin event: value
// [6:0] source, [9:8] kind (0 entry, 1 late arrival, 2 not measured), [31:16] delay; the
// interrupt agent raises irq_i[source] for 2 cycles, starting delay cycles after the cycle
// the store is reported. The meter takes c0 (the timing chapter's reference: the first cycle
// the synchronized input is high at the controller) from the probe and the D cycles from the
// retirement port (an instruction that leaves W in cycle w was in D in w - 3; the programs
// keep the measured instructions free of stalls):
//   entry: c0 to the table word in D (the first instruction retired with the entry cause),
//     and to the handler's own first instruction in D (the next one, when the table word is a
//     jump; the same one otherwise);
//   late arrival: the same for a source of kind 1 whose entry re-vectors an entry under way
//     (an earlier pin event not yet entered); without a re-vector it counts as an entry;
//   tail-chain: MRET in D to the first instruction of the chained handler in D;
//   return: MRET in D to the next instruction in D. An entry retired next after an MRET is a
//     tail-chain only if its table word is the first instruction in D after the MRET left W;
//     else it follows a return whose instruction it squashed (a replayed divide held in E1).
// Bounds of the requirement: entry and late arrival 12, tail-chain and return 8; a figure
// above its bound fails the test, as does a kind the program names in irq_lat_expect (bits
// 0 entry, 1 late arrival, 2 tail-chain, 3 return) and never shows. A program that defines
// irq_lat_count (a word) also fails unless exactly that many entries were measured (entry
// figures to the table word). At the program's store to tohost the meter prints one summary
// line per kind, which make bench reads.
class od_irq_latency_meter;
  localparam int unsigned EntryBound = 12;
  localparam int unsigned ReturnBound = 8;
  localparam int unsigned NumIds = 65;
  localparam int unsigned NumKinds = 5;  // entry table, entry handler, late, tail, return
  localparam logic [31:0] InsnMret = 32'h3020_0073;

  virtual od_rvfi_if vif;
  virtual od_core_probe_if pvif;
  od_irq_agent irq;
  od_scoreboard sb;
  int unsigned go_addr;
  int unsigned tohost_addr;
  int unsigned expect_mask;
  bit          count_given;
  int unsigned expect_count;
  longint cyc;
  // pin events: armed until the source's entry; c0 once seen
  bit armed[NumIds];
  int unsigned kind[NumIds];
  bit c0_seen[NumIds];
  longint c0[NumIds];
  // the last retired instruction was an MRET (that did not trap), in D at mret_d; since it
  // left W, the first instruction presented in D (if next_seen) is next_pc, from next_d
  bit after_mret;
  longint mret_d;
  bit next_seen;
  int unsigned next_pc;
  longint next_d;
  // the next retired instruction is the handler's own first instruction of source pend_src
  bit pend_handler;
  int unsigned pend_src;
  int unsigned pend_kind;
  // first cycle of the current presentation in D, per pc
  longint dstart[int unsigned];
  bit in_d[int unsigned];
  // statistics per kind
  int unsigned n[NumKinds];
  int unsigned lo[NumKinds];
  int unsigned hi[NumKinds];
  string names[NumKinds] = '{
      "entry_table", "entry_handler", "late_arrival", "tail_chain", "return"
  };

  function new(virtual od_rvfi_if vif, virtual od_core_probe_if pvif, od_irq_agent irq,
               od_scoreboard sb);
    this.vif = vif;
    this.pvif = pvif;
    this.irq = irq;
    this.sb = sb;
    cyc = 0;
    after_mret = 0;
    next_seen = 0;
    pend_handler = 0;
    for (int i = 0; i < NumIds; i++) begin
      armed[i] = 0;
      c0_seen[i] = 0;
    end
    for (int k = 0; k < NumKinds; k++) begin
      n[k] = 0;
      lo[k] = '1;
      hi[k] = 0;
    end
    if (od_model_elf_symbol("irq_lat_go", go_addr) == 0) go_addr = 0;
    if (od_model_elf_symbol("tohost", tohost_addr) == 0) tohost_addr = 0;
    if (od_model_elf_symbol("irq_lat_expect", expect_mask) != 0) begin
      expect_mask = od_model_read_mem(expect_mask);
    end else begin
      expect_mask = 0;
    end
    count_given = od_model_elf_symbol("irq_lat_count", expect_count) != 0;
    if (count_given) expect_count = od_model_read_mem(expect_count);
  endfunction

  function bit enabled();
    return go_addr != 0;
  endfunction

  function void record(int unsigned k, longint value, int unsigned src);
    int unsigned v;
    int unsigned bound;
    v = (value < 0) ? 0 : int'(value);
    n[k]++;
    if (v < lo[k]) lo[k] = v;
    if (v > hi[k]) hi[k] = v;
    bound = (k <= 2) ? EntryBound : ReturnBound;
    $display("[irq_lat] %s source %0d: %0d cycles", names[k], src, v);
    if (v > bound) begin
      sb.fail(
          $sformatf(
          "interrupt %s of source %0d took %0d cycles, the bound is %0d", names[k], src, v, bound));
    end
  endfunction

  // A pin event: the pulse starts delay cycles after this one.
  task pulse_after(int unsigned src, int unsigned delay);
    repeat (delay) @(vif.cb);
    irq.pulse(src, 2);
  endtask

  // An earlier pin event whose source has not been entered: the entry of src re-vectors it.
  function bit revectors(int unsigned src);
    for (int i = 0; i < NumIds; i++) begin
      if (i != src && armed[i] && c0_seen[i] && (c0[i] < c0[src])) return 1;
    end
    return 0;
  endfunction

  function void retire(od_pkg::od_rvfi_t r);
    longint d;
    int unsigned src;
    int unsigned k;
    d = dstart.exists(r.pc_rdata) ? dstart[r.pc_rdata] : cyc - 1 - 3;
    if (pend_handler) begin
      record(pend_kind == 1 ? 2 : 1, d - c0[pend_src], pend_src);
      pend_handler = 0;
    end else if (r.intr && r.intr_cause[31]) begin
      src = 32'(r.intr_cause[6:0]) - 32'd32;
      if (after_mret) begin
        if (!next_seen || (next_pc == r.pc_rdata)) record(3, d - mret_d, src);
        else record(4, next_d - mret_d, 0);
      end
      if (src < NumIds && armed[src] && c0_seen[src] && kind[src] != 2) begin
        k = (kind[src] == 1 && revectors(src)) ? 1 : 0;
        if (k == 0) record(0, d - c0[src], src);
        if (r.insn[6:0] == 7'h6f && r.insn[11:7] == 5'd0) begin
          pend_handler = 1;
          pend_src = src;
          pend_kind = k;
        end else begin
          record(k == 1 ? 2 : 1, d - c0[src], src);
        end
      end
      if (src < NumIds) armed[src] = 0;
    end else if (after_mret) begin
      record(4, d - mret_d, 0);
    end
    after_mret = !r.trap && (r.insn == InsnMret);
    next_seen = 0;
    if (after_mret) mret_d = d;
    if (!r.trap && (r.mem_wmask != 0) && ((r.mem_addr & ~32'h3) == go_addr)) begin
      src = 32'(r.mem_wdata[6:0]);
      if (src < NumIds) begin
        armed[src] = 1;
        c0_seen[src] = 0;
        kind[src] = 32'(r.mem_wdata[9:8]);
        fork
          pulse_after(32'(r.mem_wdata[6:0]), 32'(r.mem_wdata[31:16]));
        join_none
      end
    end
    if (!r.trap && (r.mem_wmask != 0) && ((r.mem_addr & ~32'h3) == tohost_addr)) begin
      report();
    end
  endfunction

  function void report();
    for (int k = 0; k < NumKinds; k++) begin
      if (n[k] == 0) begin
        $display("[irq_lat] summary %s none", names[k]);
      end else begin
        $display("[irq_lat] summary %s n=%0d min=%0d max=%0d", names[k], n[k], lo[k], hi[k]);
      end
    end
    for (int b = 0; b < 4; b++) begin
      if (expect_mask[b] && n[b+1] == 0) begin
        sb.fail($sformatf(
                "interrupt timing: the program expects %s figures, none occurred", names[b+1]));
      end
    end
    if (count_given && n[0] != expect_count) begin
      sb.fail($sformatf(
              "interrupt timing: %0d entries measured, the program expects %0d", n[0], expect_count
              ));
    end
  endfunction

  // An instruction presented in D now and not in the previous cycle starts a presentation.
  function void track_d(logic [1:0] valid, logic [31:0] pc0, logic [31:0] pc1);
    bit now[int unsigned];
    if (valid[0] === 1'b1) now[pc0] = 1;
    if (valid[1] === 1'b1) now[pc1] = 1;
    foreach (now[pc]) begin
      if (!in_d.exists(pc)) dstart[pc] = cyc;
    end
    // slot 0 is the older instruction of a bundle
    if (after_mret && !next_seen) begin
      if (valid[0] === 1'b1 && !in_d.exists(pc0)) begin
        next_seen = 1;
        next_pc = pc0;
        next_d = cyc;
      end else if (valid[1] === 1'b1 && !in_d.exists(pc1)) begin
        next_seen = 1;
        next_pc = pc1;
        next_d = cyc;
      end
    end
    in_d = now;
  endfunction

  task run();
    od_pkg::od_rvfi_t r;
    logic [63:0] sync;
    forever begin
      @(vif.cb);
      if (vif.cb.rst_ni !== 1'b1) continue;
      cyc++;
      sync = pvif.cb.irq_sync;
      track_d(pvif.cb.d_valid, pvif.cb.d_pc0, pvif.cb.d_pc1);
      for (int i = 0; i < 64; i++) begin
        if (armed[i] && !c0_seen[i] && sync[i] === 1'b1) begin
          c0_seen[i] = 1;
          c0[i] = cyc;
        end
      end
      for (int s = 0; s < od_pkg::NUM_SLOTS; s++) begin
        r = vif.cb.rvfi[s];
        if (r.valid === 1'b1) retire(r);
      end
    end
  endtask
endclass
