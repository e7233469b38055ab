// od_coverage: functional coverage of the test plan's cover points.
//
// Sampled by the retirement monitor: instruction class per slot, the classes of the two
// instructions retiring together (dual-issue pairs), cycles without retirement (stall
// lengths), traps by the class of the trapping instruction; realignment (a 32-bit instruction
// at each halfword of its line, two 16-bit instructions in one bundle), hardware-loop back
// edges, MAC operations and back-to-back MACs into one accumulator, addressing modes,
// interrupt entries (source, level, nesting depth); and once per cycle, from the design's
// probes (sample_probe, coverage builds only): branch prediction, store-buffer occupancy,
// loop-buffer lookups, AXI address handshakes. Read the results from the simulator's
// coverage data file (make coverage).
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

  // Align unit: halfword offset of a 32-bit instruction in its 64-bit line (3: it straddles
  // two lines), and bundles of two 16-bit instructions.
  int align_off_v;
  int rvc_pair_v;
  covergroup cg_align;
    cp_off: coverpoint align_off_v {bins off[] = {[0 : 3]};}
  endgroup
  covergroup cg_rvc_pair;
    cp_pair: coverpoint rvc_pair_v {bins two_16 = {1};}
  endgroup

  // Hardware loops: a back edge (a non-branch instruction whose next pc is not sequential),
  // by slot, by a 16-bit end instruction and by an end that straddles two lines.
  int loop_slot_v;
  int loop_end_kind_v;
  covergroup cg_loop;
    cp_slot: coverpoint loop_slot_v {bins slot[] = {0, 1};}
    cp_end: coverpoint loop_end_kind_v {bins w32 = {0}; bins w16 = {1}; bins straddle = {2};}
  endgroup

  // MAC unit: operation (funct3 x sub) and back-to-back MACs into one accumulator.
  int mac_f3_v;
  int mac_sub_v;
  int mac_b2b_v;
  covergroup cg_mac;
    cp_f3: coverpoint mac_f3_v {bins plain = {0}; bins sat = {1}; bins acc = {2}; bins ext = {3};}
    cp_sub: coverpoint mac_sub_v {bins sub[] = {[0 : 7]};}
    x_op: cross cp_f3, cp_sub;
  endgroup
  covergroup cg_mac_b2b;
    cp_b2b: coverpoint mac_b2b_v {bins same_acc = {1};}
  endgroup

  // Addressing modes: pointer load, store, dual load and pointer set-up (funct3) x mode (sub).
  int amode_f3_v;
  int amode_sub_v;
  covergroup cg_amode;
    cp_f3: coverpoint amode_f3_v {
      bins plw = {0};
      bins plh = {1};
      bins psw = {2};
      bins psh = {3};
      bins plxy = {4};
      bins pset = {5};
    }
    cp_mode: coverpoint amode_sub_v {bins mode[] = {[0 : 3]};}
    x_mode: cross cp_f3, cp_mode;
  endgroup

  // Interrupts: entries by source (below 8), level and shadow-stack depth after the entry.
  int irq_src_v;
  int irq_level_v;
  int irq_depth_v;
  covergroup cg_irq;
    cp_src: coverpoint irq_src_v {bins src[] = {[0 : 7]}; bins high = {[8 : 63]};}
    cp_level: coverpoint irq_level_v {bins level[] = {[1 : 15]};}
    cp_depth: coverpoint irq_depth_v {bins depth[] = {[1 : 4]};}
  endgroup

  // Per cycle, from the probes.
  int bp_kind_v;
  int sb_count_v;
  int lb_v;
  int axi_v;
  int slv_burst_v;
  int slv_len_v;
  covergroup cg_bp;
    cp_kind: coverpoint bp_kind_v {
      bins not_taken_ok = {0};
      bins taken_ok = {1};
      bins not_taken_miss = {2};
      bins taken_miss = {3};
      bins ret_ok = {5};
      bins ret_miss = {7};
    }
  endgroup
  covergroup cg_sb;
    cp_count: coverpoint sb_count_v {bins count[] = {[0 : 4]};}
  endgroup
  covergroup cg_lb;
    cp_lb: coverpoint lb_v {
      bins miss = {0}; bins hit = {1}; bins fill = {2}; bins fill_locked = {3};
    }
  endgroup
  covergroup cg_axi;
    cp_kind: coverpoint axi_v {
      bins mst_read = {0};
      bins mst_write = {1};
      bins slv_write = {2};
      bins slv_read = {3};
      bins slv_err = {4};
    }
  endgroup
  covergroup cg_axi_slv;
    cp_burst: coverpoint slv_burst_v {bins fixed = {0}; bins incr = {1}; bins wrap = {2};}
    cp_len: coverpoint slv_len_v {
      bins single = {0}; bins short_run = {[1 : 7]}; bins long_run = {[8 : 255]};
    }
  endgroup

  int last_mac_acc;

  function new();
    cg_insn = new();
    cg_pair = new();
    cg_cycle = new();
    cg_stall = new();
    cg_trap = new();
    cg_align = new();
    cg_rvc_pair = new();
    cg_loop = new();
    cg_mac = new();
    cg_mac_b2b = new();
    cg_amode = new();
    cg_irq = new();
    cg_bp = new();
    cg_sb = new();
    cg_lb = new();
    cg_axi = new();
    cg_axi_slv = new();
    stall_run = 0;
    last_mac_acc = -1;
  endfunction

  function void sample_insn(od_rvfi_txn t);
    cls_v = int'(t.cls());
    slot_v = int'(t.slot);
    cg_insn.sample();
    if (t.rvfi.trap) begin
      trap_cls_v = cls_v;
      cg_trap.sample();
    end
`ifdef OD_COVERAGE
    sample_detail(t);
`endif
  endfunction

  // The instruction-level points of the test plan beyond the class.
  function void sample_detail(od_rvfi_txn t);
    logic [31:0] i;
    logic [31:0] len;
    bit control;
    i = t.rvfi.insn;
    len = t.is_compressed() ? 32'd2 : 32'd4;
    if (!t.is_compressed()) begin
      align_off_v = int'(t.rvfi.pc_rdata[2:1]);
      cg_align.sample();
    end
    control = t.cls() inside {od_rvfi_txn::CLS_BRANCH, od_rvfi_txn::CLS_JUMP, od_rvfi_txn::CLS_SYS};
    if (!t.rvfi.trap && !control && !t.rvfi.intr && t.rvfi.pc_wdata != t.rvfi.pc_rdata + len) begin
      loop_slot_v = int'(t.slot);
      loop_end_kind_v = t.is_compressed() ? 1 : ((t.rvfi.pc_rdata[2:1] == 2'd3) ? 2 : 0);
      cg_loop.sample();
    end
    if (!t.is_compressed() && i[6:0] == 7'h0B) begin
      mac_f3_v = int'(i[14:12]);
      mac_sub_v = int'(i[27:25]);
      cg_mac.sample();
      if (i[14:12] <= 3'd1) begin
        if (last_mac_acc == int'(i[8:7])) begin
          mac_b2b_v = 1;
          cg_mac_b2b.sample();
        end
        last_mac_acc = int'(i[8:7]);
      end else begin
        last_mac_acc = -1;
      end
    end else begin
      last_mac_acc = -1;
    end
    if (!t.is_compressed() && i[6:0] == 7'h7B && i[14:12] <= 3'd5) begin
      amode_f3_v = int'(i[14:12]);
      amode_sub_v = int'(i[26:25]);
      cg_amode.sample();
    end
    if (t.rvfi.intr && t.rvfi.intr_cause[31]) begin
      irq_src_v = int'(t.rvfi.intr_cause[6:0]) - 32;
      irq_level_v = int'(t.rvfi.intr_level);
      irq_depth_v = int'(od_model_get_csr(32'h7C0) & 32'hF);
      cg_irq.sample();
    end
  endfunction

  // Once per cycle in coverage builds, with the design's probes of that cycle.
  function void sample_probe(bit bp_valid, bit bp_taken, bit bp_miss, bit bp_ret,
                             logic [2:0] sb_count, bit lb_lookup, bit lb_hit, bit lb_fill,
                             bit lb_lock, bit mst_ar, bit mst_aw, bit slv_aw, bit slv_ar,
                             logic [1:0] slv_burst, logic [7:0] slv_len, bit slv_err);
    if (bp_valid) begin
      bp_kind_v = int'(bp_taken) + 2 * int'(bp_miss) + 4 * int'(bp_ret);
      cg_bp.sample();
    end
    sb_count_v = int'(sb_count);
    cg_sb.sample();
    if (lb_lookup) begin
      lb_v = int'(lb_hit);
      cg_lb.sample();
    end
    if (lb_fill) begin
      lb_v = lb_lock ? 3 : 2;
      cg_lb.sample();
    end
    if (mst_ar) begin
      axi_v = 0;
      cg_axi.sample();
    end
    if (mst_aw) begin
      axi_v = 1;
      cg_axi.sample();
    end
    if (slv_aw || slv_ar) begin
      axi_v = slv_aw ? 2 : 3;
      cg_axi.sample();
      slv_burst_v = int'(slv_burst);
      slv_len_v = int'(slv_len);
      cg_axi_slv.sample();
    end
    if (slv_err) begin
      axi_v = 4;
      cg_axi.sample();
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
      if (t0.is_compressed() && t1.is_compressed()) begin
        rvc_pair_v = 1;
        cg_rvc_pair.sample();
      end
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
