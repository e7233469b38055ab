// od_model_irq: transaction-level model of the interrupt controller, written from the
// interrupt controller and trap unit chapter and the registers chapter of the specification.
//
// The model advances one clk_i cycle per end_cycle() call and is told nothing by the design
// except the synchronized source inputs and the cycle of each entry: it holds the pending,
// enable, trigger, active and configuration state, the effective priority of every source
// (morphing), the two-cycle resolution pipeline and the acknowledge suppression, and it
// answers request(): the source and level the controller presents in the current cycle for a
// given running level. The trap unit's decisions (acknowledge, done) come from the reference
// model's own architectural state.
//
// Register accesses: a write is queued in the store's W cycle and acts at the end of the next
// cycle; a read returns the state of its response cycle (kept in a short history).
//
// Extension points: the register map is one decode table (decode()); a source kind other than
// level and edge (a software or an internal source) is a bit in the pending update
// (next_pending()); the number of priority levels is kPrioLevels.
#ifndef OD_MODEL_IRQ_H_
#define OD_MODEL_IRQ_H_

#include <stdint.h>

#include <deque>
#include <vector>

namespace od {

class IrqCtrl {
 public:
  static constexpr uint32_t kMaxSources = 64;
  static constexpr uint32_t kPrioBits = 4;
  static constexpr uint32_t kPrioLevels = 1u << kPrioBits;  // 0 = never taken
  static constexpr uint32_t kResolveLatency = 3;
  static constexpr int kHistory = 32;  // cycles of state kept for reads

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

  // Register state in one cycle (what a read of that cycle sees).
  struct State {
    uint64_t pend = 0;
    uint64_t ie = 0;
    uint64_t trig = 0;
    uint64_t active = 0;
    SrcCfg cfg[kMaxSources];
    uint32_t eff[kMaxSources] = {};
    uint32_t count[kMaxSources] = {};
    uint32_t ctrl_en = 0;
    uint32_t thresh = 0;
    // resolution pipeline: stage 1 holds the winner of the previous cycle's eligible set,
    // win the one of two cycles before
    bool s1_valid = false;
    uint32_t s1_id = 0;
    uint32_t s1_level = 0;
    bool win_valid = false;
    uint32_t win_id = 0;
    uint32_t win_level = 0;
    // acknowledges of the last two cycles (suppression)
    bool ack1 = false;
    uint32_t ack1_id = 0;
    bool ack2 = false;
    uint32_t ack2_id = 0;
    uint64_t sync_prev = 0;
  };

  struct Request {
    bool valid = false;
    uint32_t id = 0;
    uint32_t level = 0;
  };

  void reset(uint32_t sources) {
    sources_ = sources;
    mask_ = (sources >= 64) ? ~0ull : ((1ull << sources) - 1ull);
    s_ = State();
    cycle_ = 0;
    hist_.clear();
    writes_.clear();
    ack_ = done_ = false;
  }

  uint32_t sources() const { return sources_; }
  // Morphing steps of pending sources that happened at the end of the last cycle.
  uint32_t morph_steps() const { return morph_steps_; }
  uint64_t cycle() const { return cycle_; }
  const State& state() const { return s_; }

  // The presented request of the current cycle for running level cur_level.
  Request request(uint32_t cur_level) const {
    Request r;
    if (!presented(s_)) return r;
    if (!s_.ctrl_en || s_.win_level <= s_.thresh || s_.win_level <= cur_level) return r;
    r.valid = true;
    r.id = s_.win_id;
    r.level = s_.win_level;
    return r;
  }

  // Trap-unit events of the current cycle.
  void ack(uint32_t id) {
    ack_ = true;
    ack_id_ = id;
  }
  void done(uint32_t id) {
    done_ = true;
    done_id_ = id;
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
    uint64_t sw_set = 0;
    uint64_t sw_clr = 0;
    uint64_t cfg_we = 0;
    SrcCfg new_cfg[kMaxSources];
    // Register writes that act at the end of this cycle.
    while (!writes_.empty() && writes_.front().at <= cycle_) {
      const Write& w = writes_.front();
      apply_write(w.reg, w.value, &n, &sw_set, &sw_clr, &cfg_we, new_cfg);
      writes_.pop_front();
    }
    uint64_t ack_bit = ack_ ? (1ull << ack_id_) : 0;
    uint64_t done_bit = done_ ? (1ull << done_id_) : 0;
    n.pend = next_pending(s_, sync, rise, sw_set, sw_clr, ack_bit) & mask_;
    n.active = ((s_.active & ~done_bit) | ack_bit) & mask_;
    // Morphing: the counter runs while the source waits (pending, enabled, not active).
    uint64_t waiting = s_.pend & s_.ie & ~s_.active;
    uint32_t morph_steps = 0;
    for (uint32_t i = 0; i < sources_; ++i) {
      uint64_t b = 1ull << i;
      const SrcCfg& c = s_.cfg[i];
      bool counting = (waiting & b) && !(ack_bit & b) && !(cfg_we & b) && c.men &&
                      c.period != 0 && c.prio != 0;
      if (cfg_we & b) {
        n.eff[i] = new_cfg[i].prio;
        n.count[i] = 0;
      } else if (counting) {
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
    uint64_t eligible = s_.pend & s_.ie & ~s_.active & mask_;
    n.s1_valid = false;
    n.s1_id = 0;
    n.s1_level = 0;
    for (uint32_t i = 0; i < sources_; ++i) {
      if (!((eligible >> i) & 1u) || s_.eff[i] == 0) continue;
      if (!n.s1_valid || s_.eff[i] > n.s1_level) {
        n.s1_valid = true;
        n.s1_id = i;
        n.s1_level = s_.eff[i];
      }
    }
    n.win_valid = s_.s1_valid;
    n.win_id = s_.s1_id;
    n.win_level = s_.s1_level;
    n.ack2 = s_.ack1;
    n.ack2_id = s_.ack1_id;
    n.ack1 = ack_;
    n.ack1_id = ack_id_;
    n.sync_prev = sync;
    hist_.push_back(s_);
    if ((int)hist_.size() > kHistory) hist_.pop_front();
    s_ = n;
    morph_steps_ = morph_steps;
    ack_ = done_ = false;
    ++cycle_;
  }

 private:
  enum Kind {
    kUnmapped,
    kInfo,
    kCtrl,
    kStatus,
    kIe,
    kIp,
    kIpSet,
    kIpClr,
    kTrig,
    kActive,
    kEffPrio,
    kSrcCfg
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

  // The register map of the registers chapter (interrupt controller).
  static Reg decode(uint32_t off) {
    Reg r;
    if (off & 3u) return r;
    if (off == 0x0000) r.kind = kInfo;
    if (off == 0x0004) r.kind = kCtrl;
    if (off == 0x0008) r.kind = kStatus;
    if (off >= 0x0100 && off < 0x0130) {
      static const Kind vec[6] = {kIe, kIp, kIpSet, kIpClr, kTrig, kActive};
      r.kind = vec[(off - 0x0100) >> 3];
      r.index = (off >> 2) & 1u;
    }
    if (off >= 0x0200 && off < 0x0220) {
      r.kind = kEffPrio;
      r.index = (off - 0x0200) >> 2;
    }
    if (off >= 0x1000 && off < 0x1000 + 4 * kMaxSources) {
      r.kind = kSrcCfg;
      r.index = (off - 0x1000) >> 2;
    }
    return r;
  }

  static uint32_t word_of(uint64_t v, uint32_t w) { return (uint32_t)(v >> (32 * w)); }
  static uint64_t set_word(uint64_t v, uint32_t w, uint32_t x) {
    uint64_t m = 0xffffffffull << (32 * w);
    return (v & ~m) | ((uint64_t)x << (32 * w));
  }

  static bool suppressed(const State& s) {
    return (s.ack1 && s.ack1_id == s.win_id) || (s.ack2 && s.ack2_id == s.win_id);
  }
  static bool presented(const State& s) { return s.win_valid && !suppressed(s); }

  uint32_t read_reg(const State& s, const Reg& r) const {
    switch (r.kind) {
      case kInfo: return sources_ | (kPrioBits << 8) | (kResolveLatency << 12);
      case kCtrl: return s.ctrl_en | (s.thresh << 4);
      case kStatus: {
        bool present = presented(s);
        bool req = present && s.ctrl_en && s.win_level > s.thresh;
        return s.win_id | (s.win_level << 8) | ((uint32_t)present << 30) |
               ((uint32_t)req << 31);
      }
      case kIe: return word_of(s.ie, r.index);
      case kIp: return word_of(s.pend, r.index);
      case kTrig: return word_of(s.trig, r.index);
      case kActive: return word_of(s.active, r.index);
      case kEffPrio: {
        uint32_t v = 0;
        for (uint32_t j = 0; j < 8; ++j) {
          uint32_t i = 8 * r.index + j;
          if (i < sources_) v |= s.eff[i] << (4 * j);
        }
        return v;
      }
      case kSrcCfg: return (r.index < sources_) ? s.cfg[r.index].word() : 0;
      default: return 0;  // IPSET, IPCLR
    }
  }

  void apply_write(const Reg& r, uint32_t v, State* n, uint64_t* sw_set, uint64_t* sw_clr,
                   uint64_t* cfg_we, SrcCfg* new_cfg) const {
    uint64_t vw = (uint64_t)v << (32 * r.index);
    uint64_t wm = (0xffffffffull << (32 * r.index)) & mask_;
    switch (r.kind) {
      case kCtrl:
        n->ctrl_en = v & 1u;
        n->thresh = (v >> 4) & 0xfu;
        break;
      case kIe: n->ie = (n->ie & ~wm) | (vw & wm); break;
      case kTrig: n->trig = (n->trig & ~wm) | (vw & wm); break;
      // IP: edge sources take the written bit; IPSET/IPCLR: 1 sets or clears an edge source
      case kIp:
        *sw_set |= vw & wm & s_.trig;
        *sw_clr |= ~vw & wm & s_.trig;
        break;
      case kIpSet: *sw_set |= vw & wm & s_.trig; break;
      case kIpClr: *sw_clr |= vw & wm & s_.trig; break;
      case kSrcCfg:
        if (r.index < sources_) {
          SrcCfg c = SrcCfg::from_word(v & 0xffff3fffu);
          n->cfg[r.index] = c;
          new_cfg[r.index] = c;
          *cfg_we |= 1ull << r.index;
        }
        break;
      default: break;  // read-only registers ignore writes
    }
  }

  // Pending in the next cycle: a level source follows its synchronized input; an edge source
  // is set by a rising input or a software set, else cleared by its acknowledge or a software
  // clear, else held.
  static uint64_t next_pending(const State& s, uint64_t sync, uint64_t rise, uint64_t sw_set,
                               uint64_t sw_clr, uint64_t ack_bit) {
    uint64_t edge_set = rise | sw_set;
    uint64_t edge_clr = ack_bit | sw_clr;
    uint64_t edge = edge_set | (s.pend & ~edge_clr);
    return (s.trig & edge) | (~s.trig & sync);
  }

  // One morphing step towards MLIMIT: raise to at most MLIMIT, never down; lower to at least
  // max(MLIMIT, 1), never up.
  static uint32_t stepped(const SrcCfg& c, uint32_t eff) {
    if (!c.dir) {
      if (c.limit <= eff) return eff;
      uint32_t sum = eff + c.step;
      return (sum > c.limit) ? c.limit : sum;
    }
    uint32_t floor_level = (c.limit > 1) ? c.limit : 1;
    if (floor_level >= eff) return eff;
    int32_t diff = (int32_t)eff - (int32_t)c.step;
    return (diff < (int32_t)floor_level) ? floor_level : (uint32_t)diff;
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
  uint32_t morph_steps_ = 0;
};

}  // namespace od

#endif  // OD_MODEL_IRQ_H_
