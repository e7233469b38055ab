// od_irq_model: cycle-level transaction model of the interrupt controller, written from its
// specification (the header and register map of od_irq_ctrl), not from its implementation.
//
// Use, once per clock cycle t: expect_*() give the outputs the controller must show in t
// (from the model state of t and the inputs of t); step() takes every input of t and moves
// the state to t+1. A register request of t is performed in t+1: expect_rsp() in t+1 gives
// its response (read data: the state of t+1), and a write changes the state for t+2.
// State of cycle t: the synchronizer (two flops), the registers, the morph counters, the
// winners sampled in t-1 and t-2, and the acks of t-1 and t-2.
// Levels: every effective priority 0..15 is usable. The running level is 5 bits: below 16
// thread mode (below level 0), 16 + L a handler of level L; a level L beats it when 16 + L
// is greater. THRESH = 0 is no threshold, else only levels above THRESH pass.
class od_irq_model;
  localparam int unsigned MaxSrc = 64;  // external sources at most
  localparam int unsigned BerrSrc = 64;  // the bus-error source's number
  localparam int unsigned NumIds = 65;
  localparam int unsigned Latency = 3;

  int unsigned num_src;

  // synchronizer flops and the previous synchronized value (edge detection)
  bit          meta      [NumIds];
  bit          sync      [NumIds];
  bit          sync_prev [NumIds];
  // per-source registers
  bit          ie        [NumIds];
  bit          trig      [NumIds];
  bit          pend      [NumIds];
  bit          active    [NumIds];
  int unsigned prio      [NumIds];
  int unsigned mlimit    [NumIds];
  int unsigned mstep     [NumIds];
  bit          mdir      [NumIds];
  bit          men       [NumIds];
  int unsigned mperiod   [NumIds];
  int unsigned eff       [NumIds];
  int unsigned mcount    [NumIds];
  // bus-error source: its pending bit is pend[BerrSrc] (IC_BERR.FLAG), its enable
  // ie[BerrSrc] (IC_BERR_CTRL.IE); berr_addr is IC_BERR_ADDR
  bit [31:0]   berr_addr;
  // handler table (SRC_VEC): handler address bits [31:2] and hardware-vectoring enable
  bit [29:0]   handler   [NumIds];
  bit          hwv       [NumIds];
  // global control
  bit          en;
  int unsigned thresh;
  // winners sampled one (index 0) and two (index 1) cycles ago
  bit          win_valid [2];
  int unsigned win_id    [2];
  int unsigned win_level [2];
  bit [31:0]   win_handler [2];  // the winner's SRC_VEC entry as presented (HANDLER, 2'b00)
  bit          win_hwv   [2];
  // acks one (index 0) and two (index 1) cycles ago
  bit          ack_valid [2];
  int unsigned ack_id    [2];
  // register request of the previous cycle, performed in this one
  bit          acc_req;
  bit          acc_we;
  bit [31:0]   acc_addr;
  bit [63:0]   acc_wdata;
  bit [7:0]    acc_be;
  // irq_pending_o: the request condition of the previous cycle without EN
  bit          pending_out;
  // morph steps seen (for the report of step times)
  int unsigned morph_steps;

  function new(int unsigned sources);
    num_src = sources;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < NumIds; i++) begin
      meta[i] = 0;
      sync[i] = 0;
      sync_prev[i] = 0;
      ie[i] = 0;
      trig[i] = 0;
      pend[i] = 0;
      active[i] = 0;
      prio[i] = 0;
      mlimit[i] = 0;
      mstep[i] = 0;
      mdir[i] = 0;
      men[i] = 0;
      mperiod[i] = 0;
      eff[i] = 0;
      mcount[i] = 0;
      handler[i] = '0;
      hwv[i] = 0;
    end
    en = 0;
    thresh = 0;
    berr_addr = '0;
    for (int k = 0; k < 2; k++) begin
      win_valid[k] = 0;
      win_id[k] = 0;
      win_level[k] = 0;
      win_handler[k] = '0;
      win_hwv[k] = 0;
      ack_valid[k] = 0;
      ack_id[k] = 0;
    end
    pending_out = 0;
    acc_req = 0;
    acc_we = 0;
    acc_addr = '0;
    acc_wdata = '0;
    acc_be = '0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Outputs of the current cycle
  // ------------------------------------------------------------------------------------------
  function bit expect_present();
    if (!win_valid[1]) return 0;
    for (int k = 0; k < 2; k++) begin
      if (ack_valid[k] && (ack_id[k] == win_id[1])) return 0;
    end
    return 1;
  endfunction

  function bit thresh_pass(int unsigned level);
    return (thresh == 0) || (level > thresh);
  endfunction

  function bit beats_running(int unsigned level, int unsigned cur_level);
    return (16 + level) > cur_level;
  endfunction

  function bit expect_valid(int unsigned cur_level);
    return expect_present() && en && thresh_pass(win_level[1]) &&
        beats_running(win_level[1], cur_level);
  endfunction

  function int unsigned expect_id();
    return win_id[1];
  endfunction

  function int unsigned expect_level();
    return win_level[1];
  endfunction

  // The winner's handler table entry travels with it (zero with no winner).
  function bit [31:0] expect_handler();
    return win_handler[1];
  endfunction

  function bit expect_handler_en();
    return win_hwv[1];
  endfunction

  function bit expect_pending();
    return pending_out;
  endfunction

  // Source numbers in use: the external sources and the bus-error source.
  function bit exists(int unsigned i);
    return (i < num_src) || (i == BerrSrc);
  endfunction

  function bit eligible(int unsigned i);
    return pend[i] && ie[i] && !active[i];
  endfunction

  // Linear scan: the highest effective priority; the first (lowest) source keeps a tie.
  function void winner(output bit valid, output int unsigned id, output int unsigned level);
    valid = 0;
    id = 0;
    level = 0;
    for (int unsigned i = 0; i < NumIds; i++) begin
      if (exists(i) && eligible(i) && (!valid || (eff[i] > level))) begin
        valid = 1;
        id = i;
        level = eff[i];
      end
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------
  // Offset kinds: -1 unmapped.
  function int reg_kind(int unsigned off);
    if (off == 'h0000) return 0;  // IC_INFO
    if (off == 'h0004) return 1;  // IC_CTRL
    if (off == 'h0008) return 2;  // IC_STATUS
    if (off == 'h000C) return 6;  // IC_SWI
    if (off == 'h0010) return 8;  // IC_BERR
    if (off == 'h0014) return 9;  // IC_BERR_ADDR
    if (off == 'h0018) return 10;  // IC_BERR_CTRL
    if ((off >= 'h0100) && (off < 'h0130)) return 3;  // banked vectors
    if ((off >= 'h0200) && (off < 'h0224)) return 4;  // EFFPRIO[0..8]
    if ((off >= 'h1000) && (off < 'h1104)) return 5;  // SRC_CFG[0..64]
    if ((off >= 'h2000) && (off < 'h2104)) return 7;  // SRC_VEC[0..64]
    return -1;
  endfunction

  function bit [31:0] vec_word(int unsigned which, int unsigned word);
    bit [31:0] value;
    value = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      int unsigned i;
      i = word * 32 + b;
      if (i < num_src) begin
        case (which)
          0: value[b] = ie[i];
          1: value[b] = pend[i];
          4: value[b] = trig[i];
          5: value[b] = active[i];
          default: value[b] = 0;
        endcase
      end
    end
    return value;
  endfunction

  function bit [31:0] read_reg(int unsigned off);
    bit [31:0] value;
    int unsigned i;
    value = '0;
    case (reg_kind(
        off
    ))
      0: value = (Latency << 12) | (4 << 8) | num_src;
      1: value = (thresh << 4) | 32'(en);
      2: begin
        value[6:0] = 7'(expect_id());
        value[11:8] = 4'(expect_level());
        value[30] = expect_present();
        value[31] = expect_present() && en && thresh_pass(win_level[1]);
      end
      3: value = vec_word((off - 'h100) / 8, ((off - 'h100) / 4) % 2);
      4: begin
        for (int unsigned j = 0; j < 8; j++) begin
          i = ((off - 'h200) / 4) * 8 + j;
          if (exists(i)) value[4*j+:4] = 4'(eff[i]);
        end
      end
      5: begin
        i = (off - 'h1000) / 4;
        if (exists(i)) begin
          value = (mperiod[i] << 16) | (32'(men[i]) << 13) | (32'(mdir[i]) << 12) |
                  (mstep[i] << 8) |
                  (mlimit[i] << 4) | prio[i];
        end
      end
      7: begin
        i = (off - 'h2000) / 4;
        if (exists(i)) value = {handler[i], 1'b0, hwv[i]};
      end
      8: value[0] = pend[BerrSrc];
      9: value = berr_addr;
      10: value = {30'b0, active[BerrSrc], ie[BerrSrc]};
      default: value = '0;
    endcase
    return value;
  endfunction

  // The access requested in the previous cycle: offset, write word, kind, and whether it is a
  // legal access (aligned, its 32-bit lane, exactly that lane for a write, a mapped offset).
  function void decode(output int unsigned off, output bit [31:0] wd, output int kind,
                       output bit ok);
    bit       hi;
    bit [3:0] lane;
    bit [3:0] other;
    off = 32'(acc_addr[15:0]);
    hi = acc_addr[2];
    lane = hi ? acc_be[7:4] : acc_be[3:0];
    other = hi ? acc_be[3:0] : acc_be[7:4];
    wd = hi ? acc_wdata[63:32] : acc_wdata[31:0];
    kind = reg_kind(off);
    ok = (acc_addr[1:0] == 0) && (lane == 4'hF) && (!acc_we || (other == 4'h0)) && (kind >= 0);
  endfunction

  // Response of the register port in this cycle.
  function void expect_rsp(output bit valid, output bit err, output bit [31:0] data);
    int unsigned off;
    bit [31:0]   wd;
    int          kind;
    bit          ok;
    decode(off, wd, kind, ok);
    valid = acc_req && (!acc_we || !ok);
    err = acc_req && !ok;
    data = (acc_req && !acc_we && ok) ? read_reg(off) : '0;
  endfunction

  // The next effective priority after one morph step.
  function int unsigned morph_step(int unsigned i);
    int unsigned target;
    int signed lowered;
    target = mlimit[i];
    if (!mdir[i]) begin
      if (eff[i] >= target) return eff[i];
      return (eff[i] + mstep[i] > target) ? target : eff[i] + mstep[i];
    end
    if (eff[i] <= target) return eff[i];
    lowered = int'(eff[i]) - int'(mstep[i]);
    return (lowered < int'(target)) ? target : int'(lowered);
  endfunction

  // ------------------------------------------------------------------------------------------
  // One clock edge: every input of the current cycle
  // ------------------------------------------------------------------------------------------
  function void step(input bit raw[MaxSrc], input bit req, input bit we, input bit [31:0] addr,
                     input bit [63:0] wdata, input bit [7:0] be, input bit ack,
                     input int unsigned ack_src, input bit done, input int unsigned done_src,
                     input bit repend, input int unsigned cur_level, input bit berr,
                     input bit [31:0] berr_a);
    bit          n_pend   [NumIds];
    bit          n_active [NumIds];
    bit          n_ie     [NumIds];
    bit          n_trig   [NumIds];
    int unsigned n_eff    [NumIds];
    int unsigned n_count  [NumIds];
    bit          set_sw   [NumIds];
    bit          clr_sw   [NumIds];
    bit          cfg_wr   [NumIds];
    bit          vec_wr   [NumIds];
    bit [31:0]   wd;
    int unsigned off;
    int          kind;
    bit          ok;
    bit          wv;
    int unsigned wid;
    int unsigned wlevel;
    bit [31:0]   whandler;
    bit          whwv;
    bit          n_pending;
    bit          berr_clr;

    // irq_pending_o of the next cycle, from the state of this one (before the register write)
    n_pending = expect_present() && thresh_pass(win_level[1]) &&
        beats_running(win_level[1], cur_level);

    // register access requested in the previous cycle
    decode(off, wd, kind, ok);
    berr_clr = 0;
    for (int i = 0; i < NumIds; i++) begin
      set_sw[i] = 0;
      clr_sw[i] = 0;
      cfg_wr[i] = 0;
      vec_wr[i] = 0;
      n_ie[i] = ie[i];
      n_trig[i] = trig[i];
    end
    if (acc_req && acc_we && ok) begin
      case (kind)
        1: begin
          en = wd[0];
          thresh = 32'(wd[7:4]);
        end
        3: begin
          int unsigned which;
          int unsigned word;
          which = (off - 'h100) / 8;
          word = ((off - 'h100) / 4) % 2;
          for (int unsigned b = 0; b < 32; b++) begin
            int unsigned i;
            i = word * 32 + b;
            if (i < num_src) begin
              case (which)
                0: n_ie[i] = wd[b];
                1: begin
                  set_sw[i] = wd[b];
                  clr_sw[i] = !wd[b];
                end
                2: set_sw[i] = wd[b];
                3: clr_sw[i] = wd[b];
                4: n_trig[i] = wd[b];
                default: ;
              endcase
            end
          end
        end
        5: begin
          int unsigned i;
          i = (off - 'h1000) / 4;
          if (exists(i)) cfg_wr[i] = 1;
        end
        7: begin
          int unsigned i;
          i = (off - 'h2000) / 4;
          if (exists(i)) vec_wr[i] = 1;
        end
        8: berr_clr = wd[0];
        10: n_ie[BerrSrc] = wd[0];
        6: begin
          // IC_SWI: SRC [6:0], SET [31]; only an edge source takes it (a level source's bit
          // follows its input, which the pending rule below applies)
          int unsigned i;
          i = 32'(wd[6:0]);
          if (i < num_src) begin
            set_sw[i] = wd[31];
            clr_sw[i] = !wd[31];
          end
        end
        default: ;
      endcase
    end

    // the resolution samples the eligible set of this cycle, with the winner's table entry
    winner(wv, wid, wlevel);
    whandler = wv ? {handler[wid], 2'b00} : '0;
    whwv = wv && hwv[wid];

    for (int unsigned i = 0; i < NumIds; i++) begin
      bit hit_ack;
      bit rise;
      if (!exists(i)) continue;
      hit_ack = ack && (ack_src == i);
      rise = (i < num_src) && sync[i] && !sync_prev[i];
      // pending: the bus-error flag is set by an error, cleared by IC_BERR (an error wins),
      // not by the ack
      if (i == BerrSrc) begin
        n_pend[i] = berr || (pend[i] && !berr_clr);
      end else if (trig[i]) begin
        // a done that withdraws the entry (repend) makes the edge source pending again
        n_pend[i] = (pend[i] && !hit_ack && !clr_sw[i]) || set_sw[i] || rise ||
                    (done && repend && (done_src == i));
      end else begin
        n_pend[i] = sync[i];
      end
      // active
      n_active[i] = hit_ack ? 1'b1 : (done && (done_src == i)) ? 1'b0 : active[i];
      // morphing: restart with PRIO on an SRC_CFG write (first), a done that does not
      // withdraw the entry, or a cycle neither waiting nor active; hold from the ack until
      // the entry ends (a withdrawal keeps the counter and the level); count while waiting
      n_eff[i] = prio[i];
      n_count[i] = 0;
      if (cfg_wr[i]) begin
        n_eff[i] = 32'(wd[3:0]);
      end else if (done && !repend && (done_src == i)) begin
        n_eff[i] = prio[i];
      end else if (hit_ack || active[i]) begin
        n_eff[i] = eff[i];
        n_count[i] = mcount[i];
      end else if (pend[i] && ie[i] && men[i] && (mperiod[i] != 0)) begin
        if (mcount[i] + 1 == mperiod[i]) begin
          n_eff[i] = morph_step(i);
          morph_steps++;
        end else begin
          n_count[i] = mcount[i] + 1;
          n_eff[i] = eff[i];
        end
      end
    end

    // commit the next state; the address of the first error since the flag was clear
    if (berr && (!pend[BerrSrc] || berr_clr)) berr_addr = berr_a;
    for (int unsigned i = 0; i < NumIds; i++) begin
      if (!exists(i)) continue;
      if (i < num_src) begin
        sync_prev[i] = sync[i];
        sync[i] = meta[i];
        meta[i] = raw[i];
      end
      pend[i] = n_pend[i];
      active[i] = n_active[i];
      ie[i] = n_ie[i];
      trig[i] = n_trig[i];
      eff[i] = n_eff[i];
      mcount[i] = n_count[i];
      if (cfg_wr[i]) begin
        prio[i] = 32'(wd[3:0]);
        mlimit[i] = 32'(wd[7:4]);
        mstep[i] = 32'(wd[11:8]);
        mdir[i] = wd[12];
        men[i] = wd[13];
        mperiod[i] = 32'(wd[31:16]);
      end
      if (vec_wr[i]) begin
        handler[i] = wd[31:2];
        hwv[i] = wd[0];
      end
    end
    win_valid[1] = win_valid[0];
    win_id[1] = win_id[0];
    win_level[1] = win_level[0];
    win_valid[0] = wv;
    win_id[0] = wid;
    win_level[0] = wlevel;
    pending_out = n_pending;
    win_handler[1] = win_handler[0];
    win_hwv[1] = win_hwv[0];
    win_handler[0] = whandler;
    win_hwv[0] = whwv;
    ack_valid[1] = ack_valid[0];
    ack_id[1] = ack_id[0];
    ack_valid[0] = ack;
    ack_id[0] = ack_src;
    acc_req = req;
    acc_we = we;
    acc_addr = addr;
    acc_wdata = wdata;
    acc_be = be;
  endfunction
endclass
