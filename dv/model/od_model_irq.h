// od_model_irq: transaction-level model of the interrupt controller, written from the
// interrupt controller and trap unit chapter and the registers chapter of the specification.
//
// The model advances one clk_i cycle per end_cycle() call and is told nothing by the design
// except the synchronized source inputs, the bus interface unit's failed-write pulse and the
// cycle of each entry: it holds the pending, enable, trigger, active and configuration state,
// the handler table, the bus-error source (IC_BERR), the effective priority of every source
// (morphing, held through an entry and kept over a withdrawn one), the two-cycle resolution
// pipeline and the acknowledge suppression, and it answers request(): the source, level and
// handler table entry the controller presents in the current cycle for a given running
// level. The trap unit's decisions (acknowledge, done, withdrawal) come from the reference
// model's own architectural state.
//
// Sources: 0 .. sources - 1 external, kBerrSrc the bus-error source in every configuration.
// Levels: all 16 effective priorities are usable; the running level is 5 bits (below 16
// thread mode, 16 + L a handler of level L) and a level L beats it when 16 + L is greater.
//
// Register accesses: a write is queued in the store's W cycle and acts at the end of the next
// cycle; a read returns the state of its response cycle (kept in a short history).
#ifndef OD_MODEL_IRQ_H_
#define OD_MODEL_IRQ_H_

#include <stdint.h>

#include <deque>
#include <vector>

namespace od {

class IrqCtrl {
 public:
  static constexpr uint32_t kMaxSources = 64;
  static constexpr uint32_t kBerrSrc = 64;  // the bus-error source's number
  static constexpr uint32_t kIds = 65;      // source numbers in use at most
  static constexpr uint32_t kPrioBits = 4;
  static constexpr uint32_t kPrioLevels = 1u << kPrioBits;  // every level usable
  static constexpr uint32_t kThreadMode = 0;                // running level of thread code
  static constexpr uint32_t kResolveLatency = 3;
  static constexpr int kHistory = 32;  // cycles of state kept for reads

  // Running level of a handler of effective priority level (5-bit encoding).
  static uint32_t handler_level(uint32_t level) { return kPrioLevels | level; }

  // One source's SRC_CFG fields.
  struct SrcCfg {
    uint32_t prio = 0;
    uint32_t limit = 0;
    uint32_t step = 0;
    uint32_t dir = 0;  // 0 raise, 1 lower
    uint32_t men = 0;
    uint32_t period = 0;
    uint32_t word() const {
      return prio | (limit << 4) | (step << 8) | (dir << 12) | (men << 13) | (period << 16);
    }
    static SrcCfg from_word(uint32_t w) {
      SrcCfg c;
      c.prio = w & 0xfu;
      c.limit = (w >> 4) & 0xfu;
      c.step = (w >> 8) & 0xfu;
      c.dir = (w >> 12) & 1u;
      c.men = (w >> 13) & 1u;
      c.period = w >> 16;
      return c;
    }
  };

  // Register state in one cycle (what a read of that cycle sees). Bit kBerrSrc of the source
  // sets is held in the berr_* fields (IC_BERR.FLAG, IC_BERR_CTRL.IE and ACTIVE).
  struct State {
    uint64_t pend = 0;
    uint64_t ie = 0;
    uint64_t trig = 0;
    uint64_t active = 0;
    bool berr_flag = false;
    bool berr_ie = false;
    bool berr_active = false;
    uint32_t berr_addr = 0;
    SrcCfg cfg[kIds];
    uint32_t vec[kIds] = {};  // SRC_VEC: [31:2] HANDLER, [0] HWV
    uint32_t eff[kIds] = {};
    uint32_t count[kIds] = {};
    uint32_t ctrl_en = 0;
    uint32_t thresh = 0;
    // resolution pipeline: stage 1 holds the winner of the previous cycle's eligible set,
    // win the one of two cycles before, each with its handler table entry
    bool s1_valid = false;
    uint32_t s1_id = 0;
    uint32_t s1_level = 0;
    uint32_t s1_vec = 0;
    bool win_valid = false;
    uint32_t win_id = 0;
    uint32_t win_level = 0;
    uint32_t win_vec = 0;
    // acknowledges of the last two cycles (suppression)
    bool ack1 = false;
    uint32_t ack1_id = 0;
    bool ack2 = false;
    uint32_t ack2_id = 0;
    // irq_pending_o: the request condition of the previous cycle without IC_CTRL.EN
    bool pending_out = false;
    uint64_t sync_prev = 0;
  };

  struct Request {
    bool valid = false;
    uint32_t id = 0;
    uint32_t level = 0;
    uint32_t handler = 0;  // SRC_VEC.HANDLER of the winner, bits [1:0] zero
    bool hwv = false;      // SRC_VEC.HWV of the winner
  };

  void reset(uint32_t sources) {
    sources_ = sources;
    mask_ = (sources >= 64) ? ~0ull : ((1ull << sources) - 1ull);
    s_ = State();
    cycle_ = 0;
    hist_.clear();
    writes_.clear();
    ack_ = done_ = repend_ = false;
    cur_level_ = kThreadMode;
    berr_ = false;
    berr_in_addr_ = 0;
  }

  uint32_t sources() const { return sources_; }
  // Morphing steps of pending sources that happened at the end of the last cycle.
  uint32_t morph_steps() const { return morph_steps_; }
  uint64_t cycle() const { return cycle_; }
  const State& state() const { return s_; }
  // mip.MEIP: the controller's registered irq_pending_o.
  bool pending_out() const { return s_.pending_out; }

  // The presented request of the current cycle for running level cur_level (5-bit).
  Request request(uint32_t cur_level) const {
    Request r;
    if (!passes(s_, cur_level) || !s_.ctrl_en) return r;
    r.valid = true;
    r.id = s_.win_id;
    r.level = s_.win_level;
    r.handler = s_.win_vec & ~3u;
    r.hwv = (s_.win_vec & 1u) != 0;
    return r;
  }

  // The running level the trap unit gives in the current cycle (for irq_pending_o).
  void set_cur_level(uint32_t cur_level) { cur_level_ = cur_level; }

  // Trap-unit events of the current cycle.
  void ack(uint32_t id) {
    ack_ = true;
    ack_id_ = id;
  }
  // The handler of id returned; with repend its entry was withdrawn by a late-arrival
  // re-vector, and an edge source is pending again.
  void done(uint32_t id, bool repend = false) {
    done_ = true;
    done_id_ = id;
    repend_ = repend;
  }
  // The bus interface unit's failed-write pulse of the current cycle.
  void bus_error(uint32_t addr) {
    berr_ = true;
    berr_in_addr_ = addr;
  }

  // A 32-bit store of the current cycle (its W cycle); false for an unmapped offset.
  bool write(uint32_t off, uint32_t value) {
    Reg r = decode(off);
    if (r.kind == kUnmapped) return false;
    writes_.push_back(Write{cycle_ + 1, r, value});
    return true;
  }

  // A 32-bit read with the state of cycle at (the current one or an earlier one still in the
  // history); false for an unmapped offset.
  bool read(uint32_t off, uint64_t at, uint32_t* value) const {
    Reg r = decode(off);
    if (r.kind == kUnmapped) return false;
    const State* st = &s_;
    if (at < cycle_) {
      uint64_t back = cycle_ - at;
      if (back <= hist_.size()) st = &hist_[hist_.size() - back];
    }
    *value = read_reg(*st, r);
    return true;
  }

  // Ends the current cycle: sync is the synchronized input of every source in this cycle.
  void end_cycle(uint64_t sync) {
    State n = s_;
    sync &= mask_;
    uint64_t rise = sync & ~s_.sync_prev;
    WriteEffect we;
    // Register writes that act at the end of this cycle.
    while (!writes_.empty() && writes_.front().at <= cycle_) {
      const Write& w = writes_.front();
      apply_write(w.reg, w.value, &n, &we);
      writes_.pop_front();
    }
    bool ack_b = ack_ && ack_id_ == kBerrSrc;
    bool done_b = done_ && done_id_ == kBerrSrc;
    uint64_t ack_bit = (ack_ && ack_id_ < kMaxSources) ? (1ull << ack_id_) : 0;
    uint64_t done_bit = (done_ && done_id_ < kMaxSources) ? (1ull << done_id_) : 0;
    uint64_t repend_bit = repend_ ? done_bit : 0;
    n.pend = next_pending(s_, sync, rise, we.sw_set | repend_bit, we.sw_clr, ack_bit) & mask_;
    n.active = ((s_.active & ~done_bit) | ack_bit) & mask_;
    // Bus-error source: the flag is set by a failed write, cleared by a write of 1 to
    // IC_BERR (an error in the same cycle wins); the address is that of the first error
    // since the flag was clear.
    n.berr_flag = berr_ || (s_.berr_flag && !we.berr_clr);
    if (berr_ && (!s_.berr_flag || we.berr_clr)) n.berr_addr = berr_in_addr_;
    n.berr_active = ack_b || (s_.berr_active && !done_b);
    // Morphing (registers chapter): the counter runs while the source waits (pending,
    // enabled, not active). From the cycle of its acknowledge until its entry ends, the
    // counter and the effective priority hold. They restart with PRIO on a write of
    // SRC_CFG[i] (first), in the cycle of a done that does not withdraw the entry, and in any
    // cycle the source neither waits nor is active. A done with repend (an entry withdrawn
    // by a re-vector) is no service: the source keeps both and morphs on when it waits again.
    uint32_t morph_steps = 0;
    for (uint32_t i = 0; i < kIds; ++i) {
      if (!exists(i)) continue;
      const SrcCfg& c = s_.cfg[i];
      bool hit_ack = ack_ && ack_id_ == i;
      bool served = done_ && done_id_ == i && !repend_;
      bool held = hit_ack || is_active(s_, i);
      if (we.cfg[i]) {
        n.eff[i] = n.cfg[i].prio;
        n.count[i] = 0;
      } else if (served) {
        n.eff[i] = c.prio;
        n.count[i] = 0;
      } else if (held) {
        n.eff[i] = s_.eff[i];
        n.count[i] = s_.count[i];
      } else if (eligible(s_, i) && c.men && c.period != 0) {
        if (s_.count[i] + 1 == c.period) {
          n.eff[i] = stepped(c, s_.eff[i]);
          if (n.eff[i] != s_.eff[i]) ++morph_steps;
          n.count[i] = 0;
        } else {
          n.eff[i] = s_.eff[i];
          n.count[i] = s_.count[i] + 1;
        }
      } else {
        n.eff[i] = c.prio;
        n.count[i] = 0;
      }
    }
    // Resolution: stage 1 takes this cycle's eligible set, the winner stage 1's value.
    n.s1_valid = false;
    n.s1_id = 0;
    n.s1_level = 0;
    n.s1_vec = 0;
    for (uint32_t i = 0; i < kIds; ++i) {
      if (!exists(i) || !eligible(s_, i)) continue;
      if (!n.s1_valid || s_.eff[i] > n.s1_level) {
        n.s1_valid = true;
        n.s1_id = i;
        n.s1_level = s_.eff[i];
        n.s1_vec = s_.vec[i];
      }
    }
    n.win_valid = s_.s1_valid;
    n.win_id = s_.s1_id;
    n.win_level = s_.s1_level;
    n.win_vec = s_.s1_vec;
    n.ack2 = s_.ack1;
    n.ack2_id = s_.ack1_id;
    n.ack1 = ack_;
    n.ack1_id = ack_id_;
    n.pending_out = passes(s_, cur_level_);
    n.sync_prev = sync;
    hist_.push_back(s_);
    if ((int)hist_.size() > kHistory) hist_.pop_front();
    s_ = n;
    morph_steps_ = morph_steps;
    ack_ = done_ = repend_ = berr_ = false;
    ++cycle_;
  }

 private:
  enum Kind {
    kUnmapped,
    kInfo,
    kCtrl,
    kStatus,
    kSwi,
    kBerr,
    kBerrAddr,
    kBerrCtrl,
    kIe,
    kIp,
    kIpSet,
    kIpClr,
    kTrig,
    kActive,
    kEffPrio,
    kSrcCfg,
    kSrcVec
  };
  struct Reg {
    Kind kind = kUnmapped;
    uint32_t index = 0;  // word of a banked vector, EFFPRIO word, or source
  };
  struct Write {
    uint64_t at;  // cycle at whose end the write acts
    Reg reg;
    uint32_t value;
  };
  // What the register writes of a cycle do besides changing a register.
  struct WriteEffect {
    uint64_t sw_set = 0;
    uint64_t sw_clr = 0;
    bool cfg[kIds] = {};
    bool berr_clr = false;
  };

  // The register map of the registers chapter (interrupt controller).
  static Reg decode(uint32_t off) {
    Reg r;
    if (off & 3u) return r;
    if (off == 0x0000) r.kind = kInfo;
    if (off == 0x0004) r.kind = kCtrl;
    if (off == 0x0008) r.kind = kStatus;
    if (off == 0x000C) r.kind = kSwi;
    if (off == 0x0010) r.kind = kBerr;
    if (off == 0x0014) r.kind = kBerrAddr;
    if (off == 0x0018) r.kind = kBerrCtrl;
    if (off >= 0x0100 && off < 0x0130) {
      static const Kind vec[6] = {kIe, kIp, kIpSet, kIpClr, kTrig, kActive};
      r.kind = vec[(off - 0x0100) >> 3];
      r.index = (off >> 2) & 1u;
    }
    if (off >= 0x0200 && off < 0x0224) {
      r.kind = kEffPrio;
      r.index = (off - 0x0200) >> 2;
    }
    if (off >= 0x1000 && off < 0x1000 + 4 * kIds) {
      r.kind = kSrcCfg;
      r.index = (off - 0x1000) >> 2;
    }
    if (off >= 0x2000 && off < 0x2000 + 4 * kIds) {
      r.kind = kSrcVec;
      r.index = (off - 0x2000) >> 2;
    }
    return r;
  }

  static uint32_t word_of(uint64_t v, uint32_t w) { return (uint32_t)(v >> (32 * w)); }

  bool exists(uint32_t i) const { return i < sources_ || i == kBerrSrc; }

  static bool eligible(const State& s, uint32_t i) {
    if (i == kBerrSrc) return s.berr_flag && s.berr_ie && !s.berr_active;
    uint64_t b = 1ull << i;
    return (s.pend & s.ie & ~s.active & b) != 0;
  }

  static bool is_active(const State& s, uint32_t i) {
    if (i == kBerrSrc) return s.berr_active;
    return (s.active & (1ull << i)) != 0;
  }

  static bool suppressed(const State& s) {
    return (s.ack1 && s.ack1_id == s.win_id) || (s.ack2 && s.ack2_id == s.win_id);
  }
  static bool presented(const State& s) { return s.win_valid && !suppressed(s); }
  static bool thresh_pass(const State& s, uint32_t level) {
    return s.thresh == 0 || level > s.thresh;
  }
  // The request condition without IC_CTRL.EN.
  static bool passes(const State& s, uint32_t cur_level) {
    return presented(s) && thresh_pass(s, s.win_level) && handler_level(s.win_level) > cur_level;
  }

  uint32_t read_reg(const State& s, const Reg& r) const {
    switch (r.kind) {
      case kInfo: return sources_ | (kPrioBits << 8) | (kResolveLatency << 12);
      case kCtrl: return s.ctrl_en | (s.thresh << 4);
      case kStatus: {
        bool present = presented(s);
        bool req = present && s.ctrl_en && thresh_pass(s, s.win_level);
        return s.win_id | (s.win_level << 8) | ((uint32_t)present << 30) |
               ((uint32_t)req << 31);
      }
      case kBerr: return s.berr_flag ? 1u : 0u;
      case kBerrAddr: return s.berr_addr;
      case kBerrCtrl: return (s.berr_ie ? 1u : 0u) | (s.berr_active ? 2u : 0u);
      case kIe: return word_of(s.ie, r.index);
      case kIp: return word_of(s.pend, r.index);
      case kTrig: return word_of(s.trig, r.index);
      case kActive: return word_of(s.active, r.index);
      case kEffPrio: {
        uint32_t v = 0;
        for (uint32_t j = 0; j < 8; ++j) {
          uint32_t i = 8 * r.index + j;
          if (exists(i)) v |= s.eff[i] << (4 * j);
        }
        return v;
      }
      case kSrcCfg: return exists(r.index) ? s.cfg[r.index].word() : 0;
      case kSrcVec: return exists(r.index) ? s.vec[r.index] : 0;
      default: return 0;  // IC_SWI, IPSET, IPCLR
    }
  }

  void apply_write(const Reg& r, uint32_t v, State* n, WriteEffect* we) const {
    uint64_t vw = (uint64_t)v << (32 * r.index);
    uint64_t wm = (0xffffffffull << (32 * r.index)) & mask_;
    switch (r.kind) {
      case kCtrl:
        n->ctrl_en = v & 1u;
        n->thresh = (v >> 4) & 0xfu;
        break;
      case kSwi: {
        // one edge source by number: SET [31] sets, else clears its pending bit
        uint32_t i = v & 0x7fu;
        if (i < sources_) {
          uint64_t b = (1ull << i) & s_.trig;
          if (v >> 31) {
            we->sw_set |= b;
          } else {
            we->sw_clr |= b;
          }
        }
        break;
      }
      case kBerr: we->berr_clr = (v & 1u) != 0; break;
      case kBerrCtrl: n->berr_ie = (v & 1u) != 0; break;
      case kIe: n->ie = (n->ie & ~wm) | (vw & wm); break;
      case kTrig: n->trig = (n->trig & ~wm) | (vw & wm); break;
      // IP: edge sources take the written bit; IPSET/IPCLR: 1 sets or clears an edge source
      case kIp:
        we->sw_set |= vw & wm & s_.trig;
        we->sw_clr |= ~vw & wm & s_.trig;
        break;
      case kIpSet: we->sw_set |= vw & wm & s_.trig; break;
      case kIpClr: we->sw_clr |= vw & wm & s_.trig; break;
      case kSrcCfg:
        if (exists(r.index)) {
          n->cfg[r.index] = SrcCfg::from_word(v & 0xffff3fffu);
          we->cfg[r.index] = true;
        }
        break;
      case kSrcVec:
        if (exists(r.index)) n->vec[r.index] = v & ~2u;
        break;
      default: break;  // read-only registers ignore writes
    }
  }

  // Pending in the next cycle: a level source follows its synchronized input; an edge source
  // is set by a rising input or a software set (a withdrawn entry included), else cleared by
  // its acknowledge or a software clear, else held.
  static uint64_t next_pending(const State& s, uint64_t sync, uint64_t rise, uint64_t sw_set,
                               uint64_t sw_clr, uint64_t ack_bit) {
    uint64_t edge_set = rise | sw_set;
    uint64_t edge_clr = ack_bit | sw_clr;
    uint64_t edge = edge_set | (s.pend & ~edge_clr);
    return (s.trig & edge) | (~s.trig & sync);
  }

  // One morphing step towards MLIMIT: raise to at most MLIMIT, never down; lower to at least
  // MLIMIT, never up (every level usable, level 0 included).
  static uint32_t stepped(const SrcCfg& c, uint32_t eff) {
    if (!c.dir) {
      if (c.limit <= eff) return eff;
      uint32_t sum = eff + c.step;
      return (sum > c.limit) ? c.limit : sum;
    }
    if (c.limit >= eff) return eff;
    int32_t diff = (int32_t)eff - (int32_t)c.step;
    return (diff < (int32_t)c.limit) ? c.limit : (uint32_t)diff;
  }

  uint32_t sources_ = 64;
  uint64_t mask_ = ~0ull;
  State s_;
  uint64_t cycle_ = 0;
  std::deque<State> hist_;
  std::deque<Write> writes_;
  bool ack_ = false;
  uint32_t ack_id_ = 0;
  bool done_ = false;
  uint32_t done_id_ = 0;
  bool repend_ = false;
  bool berr_ = false;
  uint32_t berr_in_addr_ = 0;
  uint32_t cur_level_ = kThreadMode;
  uint32_t morph_steps_ = 0;
};

}  // namespace od

#endif  // OD_MODEL_IRQ_H_
