// od_scoreboard: checks every retired instruction against the C++ reference model.
//
// For each instruction of the retirement channel, in program order, the model executes one
// instruction over DPI-C and the two commits are compared: pc, encoding, integer destination
// and data, second destination, FP destination, memory access (address, masks, store data)
// and trap. A read of mcycle, minstret, cycle, instret or an event counter (or their high
// halves) is not deterministic for the model: the design's value is copied into the model's
// destination register before the compare (the registers chapter names them the only such
// values). A read of LBCTL takes the design's LOCKED field [23:16], the number of locked lines
// of the loop buffer, whose contents the transaction-level model does not hold; every other
// bit of it is compared, and the programs check LOCKED against the specification. Interrupts
// are predicted: once per cycle (cycle()), after that cycle's instructions, the model's
// interrupt controller advances and judges the design's entry of that cycle, if any: it must
// be one the model allows (source, level, enables, threshold, running level, W-stage rule),
// and the model takes it itself; a request the model allows that is not entered within the
// specification's bound fails. The first instruction of the handler
// must then report the cause and level the model chose. Loads of the controller's registers
// are predicted too. A misaligned load (one that runs past its word, or a halfword inside
// the middle of one) is also compared in its read data: mem_rdata and mem_rdata_hi in the
// bytes of mem_rmask and mem_rmask_hi (load-store unit page, RVFI convention); every load is
// compared in mem_rmask_hi, the requested bytes of the next word.
// The first mismatch fails the test; later instructions are not checked because the model
// has diverged.
class od_scoreboard;
  int unsigned compared;
  int unsigned errors;
  bit failed;
  string fail_msg;
  longint unsigned expected_order;
  bit prev_trap;

  function new();
    compared = 0;
    errors = 0;
    failed = 0;
    fail_msg = "";
    expected_order = 0;
    prev_trap = 0;
  endfunction

  // Loads the program into the model. Returns 0 on success.
  function int init(string elf_path, int config_sel);
    int rc;
    rc = od_model_init(elf_path, config_sel);
    if (rc != 0) fail($sformatf("reference model could not load %s (code %0d)", elf_path, rc));
    return rc;
  endfunction

  // One cycle of the interrupt controller, after the instructions that left W in that cycle.
  // Also the branch mispredicts and loop-buffer fills of the cycle, for the corner-case counts.
  function void cycle(logic [63:0] irq_sync, bit entry, bit halted, bit serial_wait, bit rd_req,
                      logic [31:0] rd_addr, bit mispredict, logic [31:0] mispredict_pc, bit lb_fill,
                      bit bus_err, logic [31:0] bus_err_addr);
    if (failed) return;
    if (od_model_cycle(
            irq_sync[31:0],
            irq_sync[63:32],
            32'(entry),
            32'(halted),
            32'(serial_wait),
            32'(rd_req),
            rd_addr,
            32'(mispredict),
            mispredict_pc,
            32'(lb_fill),
            32'(bus_err),
            bus_err_addr
        ) != 0) begin
      fail($sformatf("interrupt: %s", od_model_error()));
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (!failed) begin
      failed = 1;
      fail_msg = msg;
      $display("[scoreboard] MISMATCH: %s", msg);
    end
  endfunction

  // LBCTL and its LOCKED field [23:16] (registers chapter).
  localparam int CsrLbctl = 'h80C;
  localparam logic [31:0] LbctlLockedMask = 32'h00FF_0000;

  // True for a read of a counter whose value the model cannot know.
  static function bit is_counter_csr(int csr);
    case (csr)
      'hB00, 'hB02, 'hB80, 'hB82, 'hC00, 'hC02, 'hC80, 'hC82: return 1;
      // event counters mhpmcounter3..31(h), hpmcounter3..31(h)
      default: return (csr[4:0] >= 3) && (csr[11:5] inside {'h58, 'h5C, 'h60, 'h64});
    endcase
  endfunction

  // The model's commit in the layout of od_rvfi_txn::sprint, destinations and memory access
  // only where the instruction has them.
  static function string model_line(
      int unsigned pc, int unsigned insn, int unsigned rd_addr, int unsigned rd_wdata,
      int unsigned rd2_addr, int unsigned rd2_wdata, int unsigned frd_we, int unsigned frd_addr,
      int unsigned frd_wdata, int unsigned mem_addr, int unsigned mem_rmask, int unsigned mem_wmask,
      int unsigned mem_wdata, int unsigned trap, int unsigned pc_next, int unsigned mem_rmask_hi,
      int unsigned mem_rdata, int unsigned mem_rdata_hi);
    string s;
    s = $sformatf("pc=%08x insn=%08x", pc, insn);
    if (rd_addr != 0) s = {s, $sformatf(" rd=x%0d:%08x", rd_addr, rd_wdata)};
    if (rd2_addr != 0) s = {s, $sformatf(" rd2=x%0d:%08x", rd2_addr, rd2_wdata)};
    if (frd_we != 0) s = {s, $sformatf(" f%0d:%08x", frd_addr, frd_wdata)};
    if (mem_rmask != 0) begin
      s = {
        s,
        $sformatf(
            " load %08x mask %01x%01x data %08x_%08x",
            mem_addr,
            mem_rmask_hi,
            mem_rmask,
            mem_rdata_hi,
            mem_rdata
        )
      };
    end
    if (mem_wmask != 0) begin
      s = {s, $sformatf(" store %08x mask %01x data %08x", mem_addr, mem_wmask, mem_wdata)};
    end
    if (trap != 0) s = {s, " trap"};
    return {s, $sformatf(" next=%08x", pc_next)};
  endfunction

  function void check(od_rvfi_txn t);
    int unsigned m_pc;
    int unsigned m_insn;
    int unsigned m_rd_addr;
    int unsigned m_rd_wdata;
    int unsigned m_rd2_addr;
    int unsigned m_rd2_wdata;
    int unsigned m_frd_we;
    int unsigned m_frd_addr;
    int unsigned m_frd_wdata;
    int unsigned m_mem_addr;
    int unsigned m_mem_rmask;
    int unsigned m_mem_rmask_hi;
    int unsigned m_mem_rdata;
    int unsigned m_mem_rdata_hi;
    logic [31:0] rbytes;
    logic [31:0] rbytes_hi;
    int unsigned m_mem_wmask;
    int unsigned m_mem_wdata;
    int unsigned m_trap;
    int unsigned m_pc_next;
    int unsigned m_cause;
    int unsigned m_level;
    bit m_taken;
    logic [31:0] wbytes;
    string where;
    od_pkg::od_rvfi_t r;

    if (failed) return;
    r = t.rvfi;
    where = $sformatf("order %0d pc %08x insn %08x", r.order, r.pc_rdata, r.insn);
    if (r.order != expected_order) begin
      fail($sformatf("%s: retirement order %0d, expected %0d", where, r.order, expected_order));
      return;
    end
    expected_order++;
    m_taken = od_model_intr_taken(m_cause, m_level) != 0;
    if (r.intr && r.intr_cause[31]) begin
      if (!m_taken) begin
        fail($sformatf(
             "%s: handler entry of cause %08x level %0d, the model took no interrupt",
             where,
             r.intr_cause,
             r.intr_level
             ));
        return;
      end else if (r.intr_cause != m_cause || 32'(r.intr_level) != m_level) begin
        fail($sformatf(
             "%s: interrupt cause %08x level %0d, model cause %08x level %0d",
             where,
             r.intr_cause,
             r.intr_level,
             m_cause,
             m_level
             ));
        return;
      end
    end else if (m_taken) begin
      fail($sformatf(
           "%s: the model took interrupt cause %08x level %0d before it, the design %s",
           where,
           m_cause,
           m_level,
           r.intr ? "reports an exception" : "none"
           ));
      return;
    end else if (r.intr && !prev_trap) begin
      fail($sformatf("%s: handler entry without a trap or an interrupt cause", where));
      return;
    end
    prev_trap = r.trap;

    if (od_model_step(
            m_pc,
            m_insn,
            m_rd_addr,
            m_rd_wdata,
            m_rd2_addr,
            m_rd2_wdata,
            m_frd_we,
            m_frd_addr,
            m_frd_wdata,
            m_mem_addr,
            m_mem_rmask,
            m_mem_wmask,
            m_mem_wdata,
            m_trap,
            m_pc_next
        ) != 0) begin
      fail($sformatf("%s: reference model error", where));
      return;
    end
    od_model_last_mem(m_mem_rmask_hi, m_mem_rdata, m_mem_rdata_hi);

    // Non-deterministic counter read: the design's value becomes the model's.
    if (!r.trap && m_trap == 0 && is_counter_csr(
            t.csr_addr()
        ) && r.rd_addr != 0 && m_rd_addr == 32'(r.rd_addr)) begin
      od_model_set_reg(32'(r.rd_addr), r.rd_wdata);
      m_rd_wdata = r.rd_wdata;
    end
    // LBCTL read: LOCKED from the design, the other bits the model's.
    if (!r.trap && m_trap == 0 && t.csr_addr() == CsrLbctl && r.rd_addr != 0 &&
        m_rd_addr == 32'(r.rd_addr)) begin
      m_rd_wdata = (m_rd_wdata & ~LbctlLockedMask) | (r.rd_wdata & LbctlLockedMask);
      od_model_set_reg(32'(r.rd_addr), m_rd_wdata);
    end

    if (r.pc_rdata != m_pc) begin
      fail($sformatf("%s: pc, model %08x", where, m_pc));
    end else if (r.insn != m_insn) begin
      fail($sformatf("%s: instruction, model %08x", where, m_insn));
    end else if (r.trap != m_trap[0]) begin
      fail($sformatf(
           "%s: trap %0b, model %0d (model next pc %08x)", where, r.trap, m_trap, m_pc_next));
    end else if (r.rd_addr != m_rd_addr[4:0] || (r.rd_addr != 0 && r.rd_wdata != m_rd_wdata)) begin
      fail($sformatf(
           "%s: rd x%0d=%08x, model x%0d=%08x", where, r.rd_addr, r.rd_wdata, m_rd_addr, m_rd_wdata
           ));
    end else if (r.rd2_addr != m_rd2_addr[4:0] ||
                 (r.rd2_addr != 0 && r.rd2_wdata != m_rd2_wdata)) begin
      fail($sformatf(
           "%s: rd2 x%0d=%08x, model x%0d=%08x",
           where,
           r.rd2_addr,
           r.rd2_wdata,
           m_rd2_addr,
           m_rd2_wdata
           ));
    end else if (r.frd_we != m_frd_we[0] ||
                 (r.frd_we && (r.frd_addr != m_frd_addr[4:0] ||
                               r.frd_wdata != m_frd_wdata))) begin
      fail($sformatf(
           "%s: frd we=%0b f%0d=%08x, model we=%0d f%0d=%08x",
           where,
           r.frd_we,
           r.frd_addr,
           r.frd_wdata,
           m_frd_we,
           m_frd_addr,
           m_frd_wdata
           ));
    end else if (r.mem_wmask != m_mem_wmask[3:0] || r.mem_rmask != m_mem_rmask[3:0] ||
                 r.mem_rmask_hi != m_mem_rmask_hi[3:0]) begin
      fail($sformatf(
           "%s: memory masks r%01x%01x w%01x at %08x, model r%01x%01x w%01x at %08x",
           where,
           r.mem_rmask_hi,
           r.mem_rmask,
           r.mem_wmask,
           r.mem_addr,
           m_mem_rmask_hi,
           m_mem_rmask,
           m_mem_wmask,
           m_mem_addr
           ));
    end else if ((r.mem_wmask != 0 || r.mem_rmask != 0) && r.mem_addr != m_mem_addr) begin
      fail($sformatf("%s: memory address %08x, model %08x", where, r.mem_addr, m_mem_addr));
    end else begin
      for (int b = 0; b < 4; b++) begin
        wbytes[8*b+:8] = {8{r.mem_wmask[b]}};
        rbytes[8*b+:8] = {8{r.mem_rmask[b]}};
        rbytes_hi[8*b+:8] = {8{r.mem_rmask_hi[b]}};
      end
      if ((r.mem_rmask_hi != 0 || r.mem_rmask == 4'h6) &&
          ((r.mem_rdata & rbytes) != (m_mem_rdata & rbytes) ||
           (r.mem_rdata_hi & rbytes_hi) != (m_mem_rdata_hi & rbytes_hi))) begin
        fail($sformatf(
             "%s: misaligned load data %08x %08x masks %01x %01x, model %08x %08x",
             where,
             r.mem_rdata,
             r.mem_rdata_hi,
             r.mem_rmask,
             r.mem_rmask_hi,
             m_mem_rdata,
             m_mem_rdata_hi
             ));
      end else if ((r.mem_wdata & wbytes) != (m_mem_wdata & wbytes)) begin
        fail($sformatf(
             "%s: store data %08x mask %01x, model %08x",
             where,
             r.mem_wdata,
             r.mem_wmask,
             m_mem_wdata
             ));
      end
    end
    if (failed) begin
      $display("[scoreboard]   design: %s", t.sprint());
      $display("[scoreboard]   model:  %s", model_line(
               m_pc, m_insn, m_rd_addr, m_rd_wdata, m_rd2_addr, m_rd2_wdata, m_frd_we, m_frd_addr,
               m_frd_wdata, m_mem_addr, m_mem_rmask, m_mem_wmask, m_mem_wdata, m_trap, m_pc_next,
               m_mem_rmask_hi, m_mem_rdata, m_mem_rdata_hi));
    end else begin
      compared++;
    end
  endfunction
endclass
