// od_scoreboard: checks every retired instruction against the C++ reference model.
//
// For each instruction of the retirement channel, in program order, the model executes one
// instruction over DPI-C and the two commits are compared: pc, encoding, integer destination
// and data, second destination, FP destination, memory access (address, masks, store data)
// and trap. A read of mcycle, minstret, cycle, instret or an event counter (or their high
// halves) is not deterministic for the model: the design's value is copied into the model's
// destination register before the compare. Likewise a load from the core-local peripheral
// region (the interrupt controller's registers, which the model does not model): the design's
// load value becomes the model's. An interrupt entry (intr with intr_cause[31] set) is given to
// the model (od_model_raise_irq with the cause and its level) before the instruction is
// stepped, so the model takes the same interrupt, or the same shadow-stack overflow, at the
// same boundary.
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

  function void fail(string msg);
    errors++;
    if (!failed) begin
      failed = 1;
      fail_msg = msg;
      $display("[scoreboard] MISMATCH: %s", msg);
    end
  endfunction

  // True for a read of a counter whose value the model cannot know.
  // Core-local peripheral region (interrupt controller registers), 64 KB.
  static function bit is_periph(logic [31:0] addr);
    return addr[31:16] == 16'h8030;
  endfunction

  static function bit is_counter_csr(int csr);
    case (csr)
      'hB00, 'hB02, 'hB80, 'hB82, 'hC00, 'hC02, 'hC80, 'hC82: return 1;
      // event counters mhpmcounter3..31(h), hpmcounter3..31(h)
      default: return (csr[4:0] >= 3) && (csr[11:5] inside {'h58, 'h5C, 'h60, 'h64});
    endcase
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
    int unsigned m_mem_wmask;
    int unsigned m_mem_wdata;
    int unsigned m_trap;
    int unsigned m_pc_next;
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
    if (r.intr && r.intr_cause[31]) begin
      od_model_set_irq_level(32'(r.intr_level));
      od_model_raise_irq({1'b0, r.intr_cause[30:0]});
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

    // Non-deterministic counter read: the design's value becomes the model's.
    if (!r.trap && m_trap == 0 && is_counter_csr(
            t.csr_addr()
        ) && r.rd_addr != 0 && m_rd_addr == 32'(r.rd_addr)) begin
      od_model_set_reg(32'(r.rd_addr), r.rd_wdata);
      m_rd_wdata = r.rd_wdata;
    end
    // Interrupt-controller register read: the design's value becomes the model's.
    if (!r.trap && m_trap == 0 && r.mem_rmask != 0 && is_periph(
            r.mem_addr
        ) && r.rd_addr != 0 && m_rd_addr == 32'(r.rd_addr)) begin
      od_model_set_reg(32'(r.rd_addr), r.rd_wdata);
      m_rd_wdata = r.rd_wdata;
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
    end else if (r.mem_wmask != m_mem_wmask[3:0] || r.mem_rmask != m_mem_rmask[3:0]) begin
      fail($sformatf(
           "%s: memory masks r%01x w%01x at %08x, model r%01x w%01x at %08x",
           where,
           r.mem_rmask,
           r.mem_wmask,
           r.mem_addr,
           m_mem_rmask,
           m_mem_wmask,
           m_mem_addr
           ));
    end else if ((r.mem_wmask != 0 || r.mem_rmask != 0) && r.mem_addr != m_mem_addr) begin
      fail($sformatf("%s: memory address %08x, model %08x", where, r.mem_addr, m_mem_addr));
    end else begin
      for (int b = 0; b < 4; b++) wbytes[8*b+:8] = {8{r.mem_wmask[b]}};
      if ((r.mem_wdata & wbytes) != (m_mem_wdata & wbytes)) begin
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
      $display(
          {"[scoreboard]   model:  pc=%08x insn=%08x rd=x%0d:%08x rd2=x%0d:%08x f%0d(%0d):%08x ",
           "mem=%08x r%01x w%01x:%08x trap=%0d next=%08x"}, m_pc, m_insn, m_rd_addr, m_rd_wdata,
            m_rd2_addr, m_rd2_wdata, m_frd_addr, m_frd_we, m_frd_wdata, m_mem_addr, m_mem_rmask,
            m_mem_wmask, m_mem_wdata, m_trap, m_pc_next);
    end else begin
      compared++;
    end
  endfunction
endclass
