// od_model: base instruction set (RV32I, M, C), Zicsr, privileged architecture (machine and
// user modes, traps, interrupts), memory map of the configuration, ELF loading and the DPI-C
// functions. The F extension is in od_model_fp.cc and the DSP extension in od_model_dsp.cc.
#include "od_model.h"

#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>

namespace od {

namespace {

// Memory map of the programmer's model.
constexpr uint32_t kItcmBase = 0x80000000u;
constexpr uint32_t kXdtcmBase = 0x80100000u;
constexpr uint32_t kYdtcmBase = 0x80200000u;
constexpr uint32_t kResetPc = 0x80000000u;

// misa: MXL = 1 (RV32), extensions C, F, I, M, U and X (non-standard extension present).
constexpr uint32_t kMisa = (1u << 30) | (1u << 2) | (1u << 5) | (1u << 8) | (1u << 12) |
                           (1u << 20) | (1u << 23);
constexpr uint32_t kMimpid = 0x00010000u;

// mstatus fields
constexpr uint32_t kMstatusMie = 1u << 3;
constexpr uint32_t kMstatusMpie = 1u << 7;
constexpr uint32_t kMstatusMppShift = 11;
constexpr uint32_t kMstatusMppMask = 3u << kMstatusMppShift;
constexpr uint32_t kMstatusMprv = 1u << 17;
constexpr uint32_t kMstatusFsShift = 13;
constexpr uint32_t kMstatusFsMask = 3u << kMstatusFsShift;
constexpr uint32_t kFsOff = 0;
constexpr uint32_t kFsDirty = 3;
constexpr uint32_t kMstatusSd = 1u << 31;
// SHSTAT fields of the trap state save (registers chapter).
constexpr int kShstatHexcShift = 10;
constexpr int kShstatXsatShift = 11;
constexpr int kShstatXnestShift = 12;
constexpr uint32_t kXnestMax = 15;

// Writable bits of mie: MSIE, MTIE, MEIE; the others read zero.
constexpr uint32_t kMieMask = 0x00000888u;
// Writable bits of mcounteren: CY and IR (no time CSR).
constexpr uint32_t kMcounterenMask = 0x5u;
// Bits of mcause: [31] interrupt, [6:0] code; the others read 0 and ignore writes.
constexpr uint32_t kMcauseMask = 0x8000007Fu;
// Bits of DSPSTAT: [0] SV, [2:1] RND (every value reads back as written).
constexpr uint32_t kDspstatMask = 0x7u;
constexpr uint32_t kDspstatSv = 0x1u;

constexpr uint32_t kPrivU = 0;
constexpr uint32_t kPrivM = 3;

inline uint32_t bits(uint32_t v, int hi, int lo) {
  return (v >> lo) & ((hi - lo == 31) ? 0xffffffffu : ((1u << (hi - lo + 1)) - 1u));
}
inline int32_t sext(uint32_t v, int width) {
  uint32_t m = 1u << (width - 1);
  v &= (width == 32) ? 0xffffffffu : ((1u << width) - 1u);
  return (int32_t)((v ^ m) - m);
}

}  // namespace

// ---------------------------------------------------------------------------------------------
// Construction and reset
// ---------------------------------------------------------------------------------------------
Model::Model() : shadow_capacity(4), config_(-1) { reset(); }

void Model::reset() {
  std::memset(x, 0, sizeof(x));
  std::memset(f, 0, sizeof(f));
  pc = kResetPc;
  priv = kPrivM;
  mstatus = kPrivM << kMstatusMppShift;  // reset 0x0000_1800: MPP = M (registers chapter)
  mie = 0;
  mip = 0;
  mtvec = 0;
  mscratch = 0;
  mepc = 0;
  mcause = 0;
  mtval = 0;
  mcounteren = 0;
  mcycle = 0;
  minstret = 0;
  fflags = 0;
  frm = 0;
  sflags = 0;
  xv = 0;
  for (int i = 0; i < 4; ++i) acc_flags[i] = 0;
  dspstat = 0;
  for (int i = 0; i < 4; ++i) acc[i] = 0;
  for (int i = 0; i < 8; ++i) {
    ptr_p[i] = 0;
    ptr_m[i] = 0;
    ptr_b[i] = 0;
    ptr_l[i] = 0;
    ptr_mode[i] = 0;
  }
  for (int i = 0; i < 2; ++i) {
    lp_start[i] = 0;
    lp_end[i] = 0;
    lp_count[i] = 0;
  }
  lbctl = 0;
  shadow.clear();
  sh_spilled = 0;
  busto = kBustoReset;
  sh_ovf = 0;
  sh_refill = 0;
  sh_wsel = 0;
  for (int i = 0; i < 4; ++i) sh_save[i] = 0;
  sh_hexc = 0;
  sh_xnest = 0;
  sh_xsat = 0;
  cur_level = 0;
  cur_id = 0;
  irq_level_ = 0;
  csr_override_.clear();
  for (int i = 0; i < 16; ++i) {
    pmpcfg_[i] = 0;
    pmpaddr_[i] = 0;
  }
  for (uint32_t& e : hpm_event_) e = 0;
  mcountinhibit_ = 0;
}

int Model::init(int config) {
  if (config != 0 && config != 1) return 1;
  config_ = config;
  reset();
  shadow_capacity = (config == 0) ? 4 : 2;
  pmp_regions_ = (config == 0) ? 8 : 4;
  hpm_counters_ = (config == 0) ? 8 : 4;
  uint32_t itcm_bytes = (config == 0) ? 64 * 1024 : 8 * 1024;
  uint32_t dtcm_bytes = (config == 0) ? 64 * 1024 : 4 * 1024;
  itcm_.base = kItcmBase;
  itcm_.bytes = itcm_bytes;
  itcm_.data.assign(itcm_bytes, 0);
  xdtcm_.base = kXdtcmBase;
  xdtcm_.bytes = dtcm_bytes;
  xdtcm_.data.assign(dtcm_bytes, 0);
  ydtcm_.base = kYdtcmBase;
  ydtcm_.bytes = dtcm_bytes;
  ydtcm_.data.assign(dtcm_bytes, 0);
  axi_.base = kAxiMemBase;
  axi_.bytes = kAxiMemBytes;
  axi_.data.assign(kAxiMemBytes, 0);
  axidev_.base = kAxiDevBase;
  axidev_.bytes = kAxiDevBytes;
  axidev_.data.assign(kAxiDevBytes, 0);
  bus_errors = 0;
  revectors = 0;
  failed_stores_.clear();
  irq_handler_ = 0;
  irq_hwv_ = false;
  symbols_.clear();
  irq_.reset((config == 0) ? 64u : 16u);
  periph_reads_.clear();
  cyc_blocked_ = cyc_retired_ = cyc_irq_ret_ = false;
  started_ = wait_first_ = intr_pending_ = run_active_ = false;
  for (int i = 0; i < kCorners; ++i) corner[i] = 0;
  cyc_loop_end_ = cyc_last_mac_ = mispredict_seen_ = fill_after_mispredict_ = false;
  halted_prev_ = step_loop_end_ = false;
  step_retired_ = 0;
  return 0;
}

// ---------------------------------------------------------------------------------------------
// ELF32 little-endian loader: PT_LOAD segments into the TCMs, and the symbol table.
// ---------------------------------------------------------------------------------------------
namespace {
inline uint32_t rd32(const std::vector<uint8_t>& b, size_t off) {
  if (off + 4 > b.size()) return 0;
  return b[off] | (b[off + 1] << 8) | (b[off + 2] << 16) | ((uint32_t)b[off + 3] << 24);
}
inline uint32_t rd16(const std::vector<uint8_t>& b, size_t off) {
  if (off + 2 > b.size()) return 0;
  return b[off] | (b[off + 1] << 8);
}
}  // namespace

int Model::load_elf(const char* path) {
  if (config_ < 0) return 1;
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    std::fprintf(stderr, "od_model: cannot open %s\n", path);
    return 1;
  }
  std::vector<uint8_t> b((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (b.size() < 52 || b[0] != 0x7f || b[1] != 'E' || b[2] != 'L' || b[3] != 'F' || b[4] != 1 ||
      b[5] != 1 || rd16(b, 18) != 243) {
    std::fprintf(stderr, "od_model: %s is not a little-endian ELF32 RISC-V file\n", path);
    return 1;
  }
  uint32_t phoff = rd32(b, 28);
  uint32_t shoff = rd32(b, 32);
  uint32_t phentsize = rd16(b, 42);
  uint32_t phnum = rd16(b, 44);
  uint32_t shentsize = rd16(b, 46);
  uint32_t shnum = rd16(b, 48);
  for (uint32_t i = 0; i < phnum; ++i) {
    size_t ph = phoff + (size_t)i * phentsize;
    if (rd32(b, ph) != 1) continue;  // PT_LOAD
    uint32_t off = rd32(b, ph + 4);
    uint32_t paddr = rd32(b, ph + 12);
    uint32_t filesz = rd32(b, ph + 16);
    uint32_t memsz = rd32(b, ph + 20);
    if (memsz == 0) continue;
    Region* r = nullptr;
    for (Region* c : {&itcm_, &xdtcm_, &ydtcm_, &axi_}) {
      if (c->contains(paddr, memsz)) r = c;
    }
    if (r == nullptr) {
      std::fprintf(stderr, "od_model: segment at 0x%08x (+0x%x) is outside the TCMs\n", paddr,
                   memsz);
      return 1;
    }
    if ((size_t)off + filesz > b.size()) return 1;
    for (uint32_t k = 0; k < memsz; ++k) {
      r->data[paddr - r->base + k] = (k < filesz) ? b[off + k] : 0;
    }
  }
  // Symbol table
  symbols_.clear();
  for (uint32_t i = 0; i < shnum; ++i) {
    size_t sh = shoff + (size_t)i * shentsize;
    if (rd32(b, sh + 4) != 2) continue;  // SHT_SYMTAB
    uint32_t off = rd32(b, sh + 16);
    uint32_t size = rd32(b, sh + 20);
    uint32_t link = rd32(b, sh + 24);
    uint32_t entsize = rd32(b, sh + 36);
    size_t strsh = shoff + (size_t)link * shentsize;
    uint32_t stroff = rd32(b, strsh + 16);
    if (entsize == 0) continue;
    for (uint32_t k = 0; k + entsize <= size; k += entsize) {
      uint32_t name = rd32(b, off + k);
      uint32_t value = rd32(b, off + k + 4);
      size_t p = (size_t)stroff + name;
      std::string s;
      while (p < b.size() && b[p] != 0) s.push_back((char)b[p++]);
      if (!s.empty() && symbols_.find(s) == symbols_.end()) symbols_[s] = value;
    }
  }
  return 0;
}

bool Model::symbol(const std::string& name, uint32_t* value) const {
  auto it = symbols_.find(name);
  if (it == symbols_.end()) return false;
  *value = it->second;
  return true;
}

// ---------------------------------------------------------------------------------------------
// Memory
// ---------------------------------------------------------------------------------------------
void Model::write_mem32(uint32_t addr, uint32_t value) {
  addr &= ~3u;
  for (Region* r : {&itcm_, &xdtcm_, &ydtcm_, &axi_}) {
    if (r->contains(addr, 4)) {
      uint8_t* p = &r->data[addr - r->base];
      for (int i = 0; i < 4; ++i) p[i] = (uint8_t)(value >> (8 * i));
    }
  }
}

uint32_t Model::read_mem32(uint32_t addr) const {
  addr &= ~3u;
  for (const Region* r : {&itcm_, &xdtcm_, &ydtcm_, &axi_, &axidev_}) {
    if (r->contains(addr, 4)) {
      const uint8_t* p = &r->data[addr - r->base];
      return p[0] | (p[1] << 8) | (p[2] << 16) | ((uint32_t)p[3] << 24);
    }
  }
  return 0;
}

// Fetch reaches the ITCM and the AXI memory; elsewhere an instruction access fault.
// Each 16-bit parcel is one PMP-checked access (a 32-bit instruction is checked as two).
uint32_t Model::fetch16(uint32_t addr, bool* ok) const {
  const Region* r = itcm_.contains(addr, 2) ? &itcm_ : (axi_.contains(addr, 2) ? &axi_ : nullptr);
  *ok = (r != nullptr) && pmp_allows(addr, 2, kPmpX);
  if (!*ok) return 0;
  const uint8_t* p = &r->data[addr - r->base];
  return p[0] | (p[1] << 8);
}

// ---------------------------------------------------------------------------------------------
// Physical memory protection
// ---------------------------------------------------------------------------------------------
bool Model::pmp_allows_priv(uint32_t addr, uint32_t size, uint32_t perm,
                            uint32_t acc_priv) const {
  if (pmp_regions_ == 0) return true;
  const uint64_t a_lo = addr;
  const uint64_t a_hi = (uint64_t)addr + size;  // exclusive
  for (uint32_t i = 0; i < pmp_regions_; ++i) {
    uint32_t mode = (pmpcfg_[i] >> 3) & 3u;
    uint64_t lo = 0;
    uint64_t hi = 0;
    if (mode == kPmpOff) continue;
    if (mode == kPmpTor) {
      lo = (i == 0) ? 0 : (uint64_t)pmpaddr_[i - 1] << 2;
      hi = (uint64_t)pmpaddr_[i] << 2;
    } else if (mode == kPmpNa4) {
      lo = (uint64_t)pmpaddr_[i] << 2;
      hi = lo + 4;
    } else {
      uint32_t t = 0;
      while (t < 32 && ((pmpaddr_[i] >> t) & 1u)) ++t;
      uint64_t granules = 1ull << (t + 1);
      lo = ((uint64_t)pmpaddr_[i] & ~(granules - 1)) << 2;
      hi = lo + (granules << 2);
    }
    if (a_hi <= lo || a_lo >= hi) continue;  // no byte of the access matches
    // The lowest-numbered entry matching any byte decides and must hold every byte.
    if (a_lo < lo || a_hi > hi) return false;
    if (acc_priv == kPrivM && !(pmpcfg_[i] & kPmpL)) return true;
    return (pmpcfg_[i] & perm) != 0;
  }
  return acc_priv == kPrivM;
}

uint32_t Model::ls_priv() const {
  if (mstatus & kMstatusMprv) return (mstatus >> kMstatusMppShift) & 3u;
  return priv;
}

bool Model::pmp_csr_read(uint32_t addr, uint32_t* value) const {
  if (addr >= 0x3A0 && addr <= 0x3A3) {
    uint32_t v = 0;
    for (uint32_t k = 0; k < 4; ++k) {
      uint32_t i = 4 * (addr - 0x3A0) + k;
      if (i < pmp_regions_) v |= (uint32_t)pmpcfg_[i] << (8 * k);
    }
    *value = v;
    return true;
  }
  if (addr >= 0x3B0 && addr <= 0x3BF) {
    uint32_t i = addr - 0x3B0;
    *value = (i < pmp_regions_) ? pmpaddr_[i] : 0;
    return true;
  }
  return false;
}

bool Model::pmp_csr_write(uint32_t addr, uint32_t v) {
  if (addr >= 0x3A0 && addr <= 0x3A3) {
    for (uint32_t k = 0; k < 4; ++k) {
      uint32_t i = 4 * (addr - 0x3A0) + k;
      if (i >= pmp_regions_ || (pmpcfg_[i] & kPmpL)) continue;
      uint8_t b = (uint8_t)((v >> (8 * k)) & 0x9Fu);  // bits [6:5] are zero
      if ((b & (kPmpR | kPmpW)) == kPmpW) continue;   // reserved R = 0, W = 1: keep the byte
      pmpcfg_[i] = b;
    }
    return true;
  }
  if (addr >= 0x3B0 && addr <= 0x3BF) {
    uint32_t i = addr - 0x3B0;
    if (i >= pmp_regions_ || (pmpcfg_[i] & kPmpL)) return true;
    if (i + 1 < pmp_regions_ && (pmpcfg_[i + 1] & kPmpL) &&
        ((pmpcfg_[i + 1] >> 3) & 3u) == kPmpTor) {
      return true;
    }
    pmpaddr_[i] = v;
    return true;
  }
  return false;
}

bool Model::in_tcm_map(uint32_t addr) const {
  return itcm_.contains(addr, 1) || xdtcm_.contains(addr, 1) || ydtcm_.contains(addr, 1) ||
         in_periph(addr);
}

// Data accesses reach the X and Y DTCMs and the AXI memory; the ITCM and everything else in
// the TCM map fault, and the rest of the AXI address space answers with an error.
// Memory a load or store reaches: the DTCMs, the ITCM (performed at W on the ITCM's core
// port; fetch sees a stored word after a later FENCE.I, which the model's fetch needs not
// wait for) and the memory behind the AXI master port.
Region* Model::data_region(uint32_t addr, uint32_t size) {
  if (itcm_.contains(addr, size)) return &itcm_;
  if (xdtcm_.contains(addr, size)) return &xdtcm_;
  if (ydtcm_.contains(addr, size)) return &ydtcm_;
  if (axi_.contains(addr, size)) return &axi_;
  if (axidev_.contains(addr, size)) return &axidev_;
  return nullptr;
}

void Model::exec_load(uint32_t addr, int size, bool is_unsigned, Commit* c, uint32_t* value) {
  // A misaligned load whose bytes all lie in the X or in the Y DTCM returns the bytes at its
  // address, also when it runs into the next 8-byte row; one that runs past a DTCM's end, and
  // every misaligned load elsewhere, traps (programmer's model, trap causes). PMP checks the
  // whole access: every granule it touches, under the lowest-numbered region that matches
  // any of its bytes (PMP page).
  const bool in_dtcm = xdtcm_.contains(addr, size) || ydtcm_.contains(addr, size);
  if ((addr & (size - 1)) != 0 && !in_dtcm) throw TrapException{kExcLoadMisaligned, addr};
  if (!pmp_allows_priv(addr, size, kPmpR, ls_priv())) throw TrapException{kExcLoadAccess, addr};
  // Interrupt-controller registers (od_model_irq.h): the state of the read's response cycle;
  // an unmapped offset answers with an error, a load access fault.
  if (in_periph(addr)) {
    if (size != 4) throw TrapException{kExcLoadAccess, addr};
    uint32_t v = 0;
    if (!irq_.read(addr - kPeriphBase, periph_read(addr), &v)) {
      throw TrapException{kExcLoadAccess, addr};
    }
    *value = v;
    c->mem_addr = addr;
    c->mem_rmask = 0xfu;
    c->mem_rdata = v;
    return;
  }
  // A silent AXI address never answers: the data-read timeout ends the load with a load
  // access fault. A late one answers after kAxiLateLatency cycles, past BUSTO unless BUSTO is
  // at least that; its data read 0 (the agent's writes there fail).
  if (addr - kAxiSilentDevBase < kAxiSilentBytes || addr - kAxiSilentMemBase < kAxiSilentBytes) {
    throw TrapException{kExcLoadAccess, addr};
  }
  if (addr - kAxiLateBase < kAxiLateBytes) {
    if (busto < kAxiLateLatency) throw TrapException{kExcLoadAccess, addr};
    *value = 0;
    c->mem_addr = addr & ~3u;
    c->mem_rmask = (((1u << size) - 1u) << (addr & 3u)) & 0xfu;
    c->mem_rdata = 0;
    return;
  }
  Region* r = data_region(addr, size);
  if (r == nullptr) throw TrapException{kExcLoadAccess, addr};
  const uint8_t* p = &r->data[addr - r->base];
  uint32_t v = 0;
  for (int i = 0; i < size; ++i) v |= (uint32_t)p[i] << (8 * i);
  if (!is_unsigned && size < 4) v = (uint32_t)sext(v, 8 * size);
  *value = v;
  set_load_fields(addr, size, *r, c);
}

// mem_addr the load's word, mem_rmask its requested bytes, mem_rmask_hi those of the next
// word (a load that runs past its word, inside its row or into the next row), mem_rdata and
// mem_rdata_hi the two words of the region (its bounds are word-aligned, so both words of a
// load inside it are too).
void Model::set_load_fields(uint32_t addr, int size, const Region& r, Commit* c) const {
  const uint32_t word = addr & ~3u;
  const uint32_t bytes = ((1u << size) - 1u) << (addr & 3u);
  auto read = [&r](uint32_t a) {
    const uint8_t* p = &r.data[a - r.base];
    return p[0] | (p[1] << 8) | (p[2] << 16) | ((uint32_t)p[3] << 24);
  };
  c->mem_addr = word;
  c->mem_rmask = bytes & 0xfu;
  c->mem_rmask_hi = (bytes >> 4) & 0xfu;
  c->mem_rdata = read(word);
  c->mem_rdata_hi = (c->mem_rmask_hi != 0) ? read(word + 4u) : 0u;
}

void Model::exec_store(uint32_t addr, int size, uint32_t value, Commit* c) {
  if ((addr & (size - 1)) != 0) throw TrapException{kExcStoreMisaligned, addr};
  if (!pmp_allows_priv(addr, size, kPmpW, ls_priv())) {
    throw TrapException{kExcStoreAccess, addr};
  }
  // A 32-bit write of an interrupt-controller register: it acts at the end of the cycle after
  // the store's W cycle; a write to an unmapped offset is ignored.
  if (in_periph(addr)) {
    if (size != 4) throw TrapException{kExcStoreAccess, addr};
    irq_.write(addr - kPeriphBase, value);
    c->mem_addr = addr;
    c->mem_wmask = 0xfu;
    c->mem_wdata = value;
    return;
  }
  Region* r = data_region(addr, size);
  uint32_t lane = addr & 3u;
  uint32_t mask = (size == 4) ? 0xffffffffu : ((1u << (8 * size)) - 1u);
  if (r == nullptr) {
    if (in_tcm_map(addr)) throw TrapException{kExcStoreAccess, addr};
    // A posted AXI write answered with an error: the store retires, the error is imprecise.
    if (addr - kTestDevBase >= kTestDevBytes) {
      ++bus_errors;
      failed_stores_.push_back(addr & ~3u);
    }
    c->mem_addr = addr & ~3u;
    c->mem_wmask = ((1u << size) - 1u) << lane;
    c->mem_wdata = (value & mask) << (8 * lane);
    return;
  }
  uint8_t* p = &r->data[addr - r->base];
  for (int i = 0; i < size; ++i) p[i] = (uint8_t)(value >> (8 * i));
  c->mem_addr = addr & ~3u;
  c->mem_wmask = ((1u << size) - 1u) << lane;
  c->mem_wdata = (value & mask) << (8 * lane);
}

// ---------------------------------------------------------------------------------------------
// Register writes (recorded in the commit)
// ---------------------------------------------------------------------------------------------
// Every integer register write sets V of its register to 0 (Z and N follow the value); the
// saturating extension forms then set V with set_x_v.
void Model::write_x(uint32_t rd, uint32_t value, Commit* c) {
  if (rd == 0) return;
  x[rd] = value;
  xv &= ~(1u << rd);
  c->rd_addr = rd;
  c->rd_wdata = value;
}

void Model::write_x2(uint32_t rd, uint32_t value, Commit* c) {
  if (rd == 0) return;
  x[rd] = value;
  xv &= ~(1u << rd);
  c->rd2_addr = rd;
  c->rd2_wdata = value;
}

void Model::write_f(uint32_t rd, uint32_t value, Commit* c) {
  f[rd] = value;
  fp_state_written_ = true;
  c->frd_we = 1;
  c->frd_addr = rd;
  c->frd_wdata = value;
}

void Model::illegal(uint32_t insn) { throw TrapException{kExcIllegal, insn}; }

bool Model::fs_off() const {
  return ((mstatus & kMstatusFsMask) >> kMstatusFsShift) == kFsOff;
}

void Model::accrue_fflags(uint32_t fl) {
  fflags |= fl;
  if (fl != 0) fp_state_written_ = true;
}

// ---------------------------------------------------------------------------------------------
// Traps
// ---------------------------------------------------------------------------------------------
void Model::take_trap(uint32_t cause, uint32_t tval, bool interrupt, uint32_t epc) {
  mepc = epc & ~1u;
  mcause = (interrupt ? 0x80000000u : 0u) | cause;
  mtval = tval;
  uint32_t mie_bit = (mstatus & kMstatusMie) ? 1u : 0u;
  mstatus &= ~(kMstatusMie | kMstatusMpie | kMstatusMppMask);
  mstatus |= (mie_bit ? kMstatusMpie : 0u) | (priv << kMstatusMppShift);
  priv = kPrivM;
  uint32_t base = mtvec & ~3u;
  pc = (interrupt && (mtvec & 1u)) ? base + 4u * cause : base;
}

// ---------------------------------------------------------------------------------------------
// Shadow stack (programmer's model, shadow-stack chapter): frame words of the SHWDATA window
//   0 mepc, 1 mcause, 2 [0] MPIE [2:1] MPP [8:4] level (5-bit) [15:9] source ([3] reads 0),
//   3..8 LPSTART0, LPEND0, LPCOUNT0, LPSTART1, LPEND1, LPCOUNT1, 9 DSPFLAGS ([7:0] f0..f7,
//   [10+3k:8+3k] V, N, Z of ak) with [20] SV and [21] LBCTL.LOCK, 10..17 a0[31:0], a0[39:32],
//   a1[31:0], ..., a3[39:32], 18 DSPXV (V of x1..x31).
// ---------------------------------------------------------------------------------------------
// The bits a frame word holds.
uint32_t Model::frame_word_mask(int word, uint32_t v) const {
  switch (word) {
    case 0:
    case 1: return v;
    case 2: {
      uint32_t mpp = (((v >> 1) & 3u) == 3u) ? 3u : 0u;
      uint32_t keep = 0xfff1u;  // MPP rebuilt below; bit 3 reserved
      return (v & keep) | (mpp << 1);
    }
    case 3:
    case 4:
    case 6:
    case 7: return v & ~1u;
    case 5:
    case 8: return v;
    case 9: return v & 0x3fffffu;
    case 18: return v & ~1u;
    default: return (word & 1) ? (v & 0xffu) : v;  // odd words 11..17: accumulator bits 39:32
  }
}

Model::Frame Model::make_frame() const {
  Frame fr;
  uint32_t mpie = (mstatus & kMstatusMpie) ? 1u : 0u;
  uint32_t mpp = (mstatus >> kMstatusMppShift) & 3u;
  fr.w[2] = mpie | (mpp << 1) | (cur_level << 4) | (cur_id << 9);
  fr.w[0] = mepc;
  fr.w[1] = mcause;
  for (int i = 0; i < 2; ++i) {
    fr.w[3 + 3 * i] = lp_start[i];
    fr.w[4 + 3 * i] = lp_end[i];
    fr.w[5 + 3 * i] = lp_count[i];
  }
  fr.w[9] = dspflags() | ((dspstat & kDspstatSv) << 20) | ((lbctl & kLbctlLock) << 21);
  fr.w[18] = xv;
  for (int i = 0; i < 4; ++i) {
    uint64_t a = (uint64_t)acc[i];
    fr.w[10 + 2 * i] = (uint32_t)a;
    fr.w[11 + 2 * i] = (uint32_t)(a >> 32) & 0xffu;
  }
  for (int k = 0; k < kFrameWords; ++k) fr.w[k] = frame_word_mask(k, fr.w[k]);
  return fr;
}

void Model::restore_frame(const Frame& fr) {
  mepc = fr.w[0] & ~1u;
  mcause = fr.w[1] & kMcauseMask;
  mstatus &= ~(kMstatusMpie | kMstatusMppMask);
  mstatus |= ((fr.w[2] & 1u) ? kMstatusMpie : 0u) | (((fr.w[2] >> 1) & 3u) << kMstatusMppShift);
  cur_level = (fr.w[2] >> 4) & 0x1fu;
  cur_id = (fr.w[2] >> 9) & 0x7fu;
  for (int i = 0; i < 2; ++i) {
    lp_start[i] = fr.w[3 + 3 * i] & ~1u;
    lp_end[i] = fr.w[4 + 3 * i] & ~1u;
    lp_count[i] = fr.w[5 + 3 * i];
  }
  set_dspflags(fr.w[9]);
  // the frame holds SV only; RND keeps the handler's value
  dspstat = (dspstat & ~kDspstatSv) | ((fr.w[9] >> 20) & kDspstatSv);
  xv = fr.w[18] & ~1u;
  // the frame holds LBCTL.LOCK only; NOFILL keeps the handler's value
  lbctl = (lbctl & ~kLbctlLock) | ((fr.w[9] >> 21) & kLbctlLock);
  for (int i = 0; i < 4; ++i) {
    uint64_t a = (uint64_t)fr.w[10 + 2 * i] | ((uint64_t)(fr.w[11 + 2 * i] & 0xffu) << 32);
    acc[i] = (int64_t)(a << 24) >> 24;
  }
}

// The running handler's trap state, kept in SH_SAVE while an exception taken in the handler
// (the overflow and refill exceptions included) is handled.
void Model::save_trap_state() {
  sh_save[0] = mepc;
  sh_save[1] = mcause;
  sh_save[2] = (mstatus & kMstatusMpie) ? 1u : 0u;
  sh_save[3] = (mstatus >> kMstatusMppShift) & 3u;
}

// A synchronous exception at W (trap unit page, exceptions inside a handler): in a running
// interrupt handler with no state saved, the handler's mepc, mcause, MPIE and MPP go to
// SH_SAVE first (HEXC); with the state saved already, XNEST counts the nesting. The overflow
// and refill exceptions have made their own save (OVF) before they reach here.
void Model::take_exception(uint32_t cause, uint32_t tval, uint32_t epc) {
  if (cause != kExcShadowOverflow) {
    if (trap_state_saved()) {
      // XNEST saturates: an exception at 15 is taken but not counted, and sets XSAT.
      if (sh_xnest < kXnestMax) ++sh_xnest;
      else sh_xsat = 1;
    } else if (cur_level != 0) {
      save_trap_state();
      sh_hexc = 1;
      sh_xnest = 0;
      sh_xsat = 0;
    }
  }
  take_trap(cause, tval, false, epc);
}

// Handler of an interrupt entry (trap unit page, interrupt entry): the source's own handler
// when its handler table entry has HWV set, else the vectored table word of the cause, else
// mtvec.BASE. The table word is {mtvec.BASE[31:9], cause[6:0], 2'b00}.
uint32_t Model::irq_vector(uint32_t cause) const {
  uint32_t base = mtvec & ~3u;
  if (irq_hwv_) return irq_handler_;
  if (!(mtvec & 1u)) return base;
  return (base & ~0x1ffu) | ((cause & 0x7fu) << 2);
}

void Model::raise_irq(uint32_t cause) {
  cause &= 0x7fffffffu;
  if (cause < kIrqExtBase) {
    take_trap(cause, 0, true, pc);
    return;
  }
  if (shadow.size() >= shadow_capacity) {
    // No room for the frame: the interrupt stays pending and software spills the oldest frame.
    save_trap_state();
    sh_ovf = 1;
    sh_refill = 0;
    take_trap(kExcShadowOverflow, 0, false, pc);
    return;
  }
  shadow.push_back(make_frame());
  // The handler runs with both hardware loops inactive: every loop register reads 0 until the
  // handler sets a loop up; the return restores the interrupted loops from the frame. The
  // entry clears LBCTL.LOCK, which the frame holds (shadow-stack page, push); NOFILL is not in
  // the frame and is left as it is by the entry and the return.
  for (int i = 0; i < 2; ++i) {
    lp_start[i] = 0;
    lp_end[i] = 0;
    lp_count[i] = 0;
  }
  lbctl &= ~kLbctlLock;
  // MIE unchanged, so a higher level preempts the handler; an entry from U mode (taken
  // whatever MIE holds) sets it.
  uint32_t mie_bit = ((mstatus & kMstatusMie) || priv == kPrivU) ? kMstatusMie : 0u;
  take_trap(cause, 0, true, pc);
  mstatus |= mie_bit;
  pc = irq_vector(cause);
  cur_level = IrqCtrl::handler_level(irq_level_);
  cur_id = (cause - kIrqExtBase) & 0x7fu;
}

// MRET (trap unit page, exceptions inside a handler; return, tail-chaining, refill): the
// trap unit's state decides, never mcause. With the handler's trap state saved, the MRET of a
// nested exception counts XNEST down and the last one reloads SH_SAVE; otherwise, in a running
// handler, it is an interrupt return that pops the newest frame, or raises the refill
// exception when every frame has been spilled; in thread code it is the privileged MRET.
void Model::do_mret(uint32_t insn, uint32_t* next_pc) {
  if (priv != kPrivM) illegal(insn);
  bool saved = trap_state_saved();
  bool irq_ret = !saved && cur_level != 0;
  if (irq_ret && shadow.empty() && sh_spilled > 0) {
    save_trap_state();
    sh_ovf = 1;
    sh_refill = 1;
    throw TrapException{kExcShadowOverflow, 1};
  }
  uint32_t mpp = (mstatus >> kMstatusMppShift) & 3u;
  uint32_t mpie = (mstatus & kMstatusMpie) ? 1u : 0u;
  mstatus &= ~(kMstatusMie | kMstatusMppMask);
  mstatus |= (mpie ? kMstatusMie : 0u) | kMstatusMpie;  // MPP = U
  // An MRET to a mode below M clears MPRV (privileged specification, mstatus).
  if (mpp != kPrivM) mstatus &= ~kMstatusMprv;
  priv = mpp;
  *next_pc = mepc;
  if (saved) {
    if (sh_xnest > 0) {
      --sh_xnest;
      return;
    }
    mepc = sh_save[0];
    mcause = sh_save[1];
    mstatus &= ~(kMstatusMpie | kMstatusMppMask);
    mstatus |= (sh_save[2] ? kMstatusMpie : 0u) | (sh_save[3] << kMstatusMppShift);
    sh_ovf = 0;
    sh_refill = 0;
    sh_hexc = 0;
    sh_xsat = 0;
  } else if (irq_ret && !shadow.empty()) {
    // The running source's handler is done; the controller may present it again.
    irq_.done(cur_id);
    cyc_irq_ret_ = true;
    restore_frame(shadow.back());
    shadow.pop_back();
  }
}

// ---------------------------------------------------------------------------------------------
// CSRs
// ---------------------------------------------------------------------------------------------
// Reads a CSR without privilege checks; false for an address that does not exist.
bool Model::csr_read(uint32_t addr, uint32_t* value) {
  auto ov = csr_override_.find(addr);
  uint32_t v = 0;
  switch (addr) {
    case 0x001: v = fflags; break;
    case 0x002: v = frm; break;
    case 0x003: v = (frm << 5) | fflags; break;
    case 0x800: v = dspstat; break;
    case 0x801: v = dspflags(); break;
    case 0x802: v = xv & ~1u; break;
    case 0x804: v = lp_start[0]; break;
    case 0x805: v = lp_end[0]; break;
    case 0x806: v = lp_count[0]; break;
    case 0x808: v = lp_start[1]; break;
    case 0x809: v = lp_end[1]; break;
    case 0x80A: v = lp_count[1]; break;
    case 0x80C: v = lbctl; break;  // LOCKED [23:16] reads 0: the design's value replaces it
    case 0xC00:
    case 0xB00: v = (uint32_t)mcycle; break;
    case 0xC80:
    case 0xB80: v = (uint32_t)(mcycle >> 32); break;
    case 0xC02:
    case 0xB02: v = (uint32_t)minstret; break;
    case 0xC82:
    case 0xB82: v = (uint32_t)(minstret >> 32); break;
    case 0x300:
      v = mstatus;
      if ((mstatus & kMstatusFsMask) == kMstatusFsMask) v |= kMstatusSd;
      break;
    case 0x301: v = kMisa; break;
    case 0x304: v = mie; break;
    case 0x305: v = mtvec; break;
    case 0x306: v = mcounteren; break;
    case 0x310: v = 0; break;  // mstatush: no fields in this implementation
    case 0x340: v = mscratch; break;
    case 0x341: v = mepc; break;
    case 0x342: v = mcause; break;
    case 0x343: v = mtval; break;
    case 0x344:
      v = mip;
      if (irq_.pending_out()) v |= 1u << 11;  // MEIP
      break;
    case 0x7C0:
      v = (uint32_t)shadow.size() | (shadow_capacity << 4) | (sh_ovf << 8) | (sh_refill << 9) |
          (sh_hexc << kShstatHexcShift) | (sh_xsat << kShstatXsatShift) |
          (sh_xnest << kShstatXnestShift) | (sh_spilled << 16);
      break;
    case 0x7C1: v = sh_wsel; break;
    case 0x7C4: v = busto; break;
    case 0x7C2: v = (!shadow.empty() && sh_wsel < (uint32_t)kFrameWords) ? shadow[0].w[sh_wsel] : 0;
      break;
    case 0xF11: v = 0; break;
    case 0xF12: v = 0; break;
    case 0xF13: v = kMimpid; break;
    case 0xF14: v = 0; break;
    default:
      if (!pmp_csr_read(addr, &v) && !hpm_csr_read(addr, &v)) return false;
      break;
  }
  *value = (ov != csr_override_.end()) ? ov->second : v;
  return true;
}

// Writes a CSR (address known to exist and to be writable).
bool Model::csr_write(uint32_t addr, uint32_t v) {
  switch (addr) {
    case 0x001:
      fflags = v & 0x1f;
      fp_state_written_ = true;
      break;
    case 0x002:
      frm = v & 0x7;
      fp_state_written_ = true;
      break;
    case 0x003:
      fflags = v & 0x1f;
      frm = (v >> 5) & 0x7;
      fp_state_written_ = true;
      break;
    case 0x800: dspstat = v & kDspstatMask; break;
    case 0x801: set_dspflags(v); break;
    case 0x802: xv = v & ~1u; break;
    case 0x804: lp_start[0] = v & ~1u; break;
    case 0x805: lp_end[0] = v & ~1u; break;
    case 0x806: lp_count[0] = v; break;
    case 0x808: lp_start[1] = v & ~1u; break;
    case 0x809: lp_end[1] = v & ~1u; break;
    case 0x80A: lp_count[1] = v; break;
    case 0x80C: lbctl = v & kLbctlStored; break;  // UNLOCK_ALL acts on the lines only
    case 0xB00:
      mcycle = (mcycle & 0xffffffff00000000ull) | v;
      mcycle_written_ = true;
      break;
    case 0xB80:
      mcycle = (mcycle & 0xffffffffull) | ((uint64_t)v << 32);
      mcycle_written_ = true;
      break;
    case 0xB02:
      minstret = (minstret & 0xffffffff00000000ull) | v;
      minstret_written_ = true;
      break;
    case 0xB82:
      minstret = (minstret & 0xffffffffull) | ((uint64_t)v << 32);
      minstret_written_ = true;
      break;
    case 0x300: {
      uint32_t mpp = (v >> kMstatusMppShift) & 3u;
      uint32_t old_mpp = (mstatus >> kMstatusMppShift) & 3u;
      // MPP holds M or U only; another value leaves the field unchanged.
      if (mpp != kPrivM && mpp != kPrivU) mpp = old_mpp;
      uint32_t keep = kMstatusMie | kMstatusMpie | kMstatusMprv | kMstatusFsMask;
      mstatus = (v & keep) | (mpp << kMstatusMppShift);
      break;
    }
    case 0x301: break;  // misa: not writable
    case 0x304: mie = v & kMieMask; break;
    case 0x305: mtvec = v & ~2u; break;  // modes 0 (direct) and 1 (vectored)
    case 0x306: mcounteren = v & (kMcounterenMask | (((1u << hpm_counters_) - 1u) << 3)); break;
    case 0x310: break;
    case 0x340: mscratch = v; break;
    case 0x341: mepc = v & ~1u; break;
    case 0x342: mcause = v & kMcauseMask; break;
    case 0x343: mtval = v; break;
    case 0x344: break;  // mip: pending bits follow the interrupt lines
    case 0x7C0: {
      // [31:30] command: 1 DROP the oldest frame (spilled), 2 INSERT an oldest frame (refill).
      uint32_t cmd = v >> 30;
      if (cmd == 1 && !shadow.empty()) {
        shadow.erase(shadow.begin());
        if (sh_spilled < 255) ++sh_spilled;
      } else if (cmd == 2 && shadow.size() < shadow_capacity && sh_spilled > 0) {
        Frame fr;
        for (int k = 0; k < kFrameWords; ++k) fr.w[k] = 0;
        shadow.insert(shadow.begin(), fr);
        --sh_spilled;
      }
      break;
    }
    case 0x7C1: sh_wsel = v & 0x1fu; break;
    case 0x7C4: busto = ((v & 0xffffu) < kBustoMin) ? kBustoMin : (v & 0xffffu); break;
    case 0x7C2:
      if (!shadow.empty() && sh_wsel < (uint32_t)kFrameWords) {
        shadow[0].w[sh_wsel] = frame_word_mask((int)sh_wsel, v);
      }
      break;
    default: return pmp_csr_write(addr, v) || hpm_csr_write(addr, v);
  }
  return true;
}

// Event counters (programmer's model, "Event counters"): mcountinhibit (bits 0, 2 and 3 ..
// 2 + hpm_counters_), mhpmevent3.. (the low 5 bits of the written value) and the counters
// mhpmcounter3..(h), hpmcounter3..(h), which read 0 here (the design's value replaces a read)
// and take writes without a model state. Unimplemented counters and selects read 0.
bool Model::hpm_csr_read(uint32_t addr, uint32_t* value) const {
  uint32_t k = addr & 0x1fu;
  uint32_t group = addr & ~0x1fu;
  if (addr == 0x320) {
    *value = mcountinhibit_;
    return true;
  }
  if (k < 3) return false;
  if (group == 0x320) {
    *value = (k - 3 < hpm_counters_) ? hpm_event_[k - 3] : 0;
    return true;
  }
  if (group == 0xB00 || group == 0xB80 || group == 0xC00 || group == 0xC80) {
    *value = 0;
    return true;
  }
  return false;
}

bool Model::hpm_csr_write(uint32_t addr, uint32_t v) {
  uint32_t k = addr & 0x1fu;
  uint32_t group = addr & ~0x1fu;
  if (addr == 0x320) {
    uint32_t mask = 0x5u;
    for (uint32_t i = 0; i < hpm_counters_; ++i) mask |= 1u << (i + 3);
    mcountinhibit_ = v & mask;
    return true;
  }
  if (k < 3) return false;
  if (group == 0x320) {
    if (k - 3 < hpm_counters_) hpm_event_[k - 3] = v & 0x1fu;
    return true;
  }
  return group == 0xB00 || group == 0xB80;
}

// ---------------------------------------------------------------------------------------------
// Interrupt controller and trap-unit entry, one clk_i cycle (interrupt controller and trap unit
// chapter; interrupt entry bound of the timing chapter)
// ---------------------------------------------------------------------------------------------
// Entry bound: the first handler instruction is in D at most 12 cycles after c0; the request
// is presented in c3 and the entry at W is 3 cycles before D, so an entry comes at most 6
// cycles after the first cycle of the request, plus one per W cycle with a CSR, system or
// loop-unit instruction and per cycle waiting for the previous handler's first instruction.
constexpr uint64_t kEntryBoundCycles = 12 - 3 - 3;

// Response cycle of the register read of a load to addr now in W: the newest read request for
// its word whose response came before the W cycle (older ones were squashed loads).
uint32_t Model::periph_read(uint32_t addr) {
  uint64_t now = irq_.cycle();
  uint64_t at = (now > 0) ? now - 1 : 0;
  bool found = false;
  // The read is made at W by the load itself (never speculatively): its response may be in the
  // cycle the load is stepped.
  while (!periph_reads_.empty() && periph_reads_.front().cycle <= now) {
    if ((periph_reads_.front().addr >> 3) == (addr >> 3)) {
      at = periph_reads_.front().cycle;
      found = true;
    }
    periph_reads_.pop_front();
  }
  (void)found;
  return (uint32_t)at;
}

bool Model::cycle(const CycleIn& in, std::string* err) {
  char buf[320];
  bool ok = true;
  uint32_t mie_bit = (mstatus >> 3) & 1u;
  bool enabled = ((mie >> 11) & 1u) && (mie_bit || priv == kPrivU);
  IrqCtrl::Request r = irq_.request(cur_level);
  bool takeable = r.valid && enabled && !trap_state_saved() && started_ && !in.halted;
  bool blocked = cyc_blocked_ && !cyc_irq_ret_;
  // An entry (or tail-chain) is under way until its handler's first instruction retires.
  bool waiting = wait_first_ && !cyc_retired_;
  // Bus-error pulse: the failed write must be one the model executed.
  if (in.bus_err) {
    bool found = false;
    for (auto it = failed_stores_.begin(); it != failed_stores_.end(); ++it) {
      if (*it == (in.bus_err_addr & ~3u)) {
        failed_stores_.erase(it);
        found = true;
        break;
      }
    }
    if (!found) {
      std::snprintf(buf, sizeof(buf),
                    "cycle %llu: bus-error pulse for address %08x, which no store the model "
                    "executed failed at",
                    (unsigned long long)irq_.cycle(), in.bus_err_addr);
      *err = buf;
      ok = false;
    }
    irq_.bus_error(in.bus_err_addr);
  }
  // Corner cases (od_model_corner_count).
  if (in.mispredict) {
    for (int i = 0; i < 2; ++i) {
      if (lp_count[i] != 0 && in.mispredict_pc >= lp_start[i] && in.mispredict_pc <= lp_end[i]) {
        mispredict_seen_ = true;
        mispredict_cycle_ = irq_.cycle();
        fill_after_mispredict_ = false;
      }
    }
  }
  if (in.lb_fill && mispredict_seen_) fill_after_mispredict_ = true;
  bool refill_window = mispredict_seen_ && fill_after_mispredict_ &&
                       irq_.cycle() - mispredict_cycle_ <= 16;
  if (sh_ovf && irq_.morph_steps() != 0) ++corner[2];
  if (in.halted && !halted_prev_ && step_retired_ == 1 && step_loop_end_) ++corner[3];
  if (in.halted) step_retired_ = 0;
  halted_prev_ = in.halted;
  if (in.entry) {
    const char* why = nullptr;
    if (!r.valid) why = "no source is presented above the running level and the threshold";
    else if (!enabled) why = "mstatus.MIE = 0 in M mode or mie.MEIE = 0";
    else if (trap_state_saved()) why = "a handler's trap state is saved (SHSTAT.OVF or HEXC)";
    else if (blocked) why = "an exception, CSR, system or loop-unit instruction left W";
    else if (!started_) why = "no instruction has retired since reset";
    if (why != nullptr) {
      std::snprintf(buf, sizeof(buf),
                    "cycle %llu: interrupt entry the model does not allow: %s (running level "
                    "%u, model request %s source %u level %u)",
                    (unsigned long long)irq_.cycle(), why, cur_level, r.valid ? "of" : "none",
                    r.id, r.level);
      *err = buf;
      ok = false;
    } else if (waiting) {
      // Late arrival (trap unit page): the entry under way is re-vectored to the higher
      // source; no new frame, mepc, MPIE, MPP, mode and MIE stay the entry's; the entered
      // source is withdrawn (an edge source pending again).
      irq_.done(cur_id, true);
      irq_.ack(r.id);
      irq_handler_ = r.handler;
      irq_hwv_ = r.hwv;
      mcause = 0x80000000u | (kIrqExtBase + r.id);
      mtval = 0;
      cur_level = IrqCtrl::handler_level(r.level);
      cur_id = r.id;
      pc = irq_vector(kIrqExtBase + r.id);
      intr_pending_ = true;
      intr_cause_ = mcause;
      intr_level_ = r.level;
      ++revectors;
      ++corner[4];
    } else {
      bool full = shadow.size() >= shadow_capacity;
      if (cyc_loop_end_ && refill_window) ++corner[0];
      if (cyc_last_mac_ && next_is_flag_predicated()) ++corner[1];
      set_irq_level(r.level);
      irq_handler_ = r.handler;
      irq_hwv_ = r.hwv;
      raise_irq(kIrqExtBase + r.id);
      if (!full) irq_.ack(r.id);
      intr_pending_ = true;
      intr_cause_ = 0x80000000u | (kIrqExtBase + r.id);
      intr_level_ = r.level;
      wait_first_ = true;
    }
    run_active_ = false;
  } else if (takeable) {
    if (!run_active_) {
      run_active_ = true;
      run_start_ = irq_.cycle();
      run_id_ = r.id;
      run_allow_ = 0;
    }
    // An access outside the TCMs held at W delays the entry without bound (timing chapter,
    // "Accesses outside the TCMs"): its cycles do not count.
    if (in.serial_wait) ++run_allow_;
    if (irq_.cycle() - run_start_ > kEntryBoundCycles + run_allow_) {
      std::snprintf(buf, sizeof(buf),
                    "cycle %llu: source %u (level %u) takeable since cycle %llu was not entered "
                    "within the entry bound (%llu cycles, %u more for the waits the "
                    "specification allows)",
                    (unsigned long long)irq_.cycle(), run_id_, r.level,
                    (unsigned long long)run_start_, (unsigned long long)kEntryBoundCycles,
                    run_allow_);
      *err = buf;
      ok = false;
      run_active_ = false;
    }
  } else {
    run_active_ = false;
  }
  if (cyc_retired_ && !in.entry) wait_first_ = false;
  if (in.rd_req) periph_reads_.push_back(PeriphRead{in.rd_addr, irq_.cycle() + 1});
  irq_.set_cur_level(cur_level);
  irq_.end_cycle(in.sync);
  cyc_blocked_ = cyc_retired_ = cyc_irq_ret_ = false;
  cyc_loop_end_ = cyc_last_mac_ = false;
  return ok;
}

// The instruction at pc is an extension instruction predicated on Z, N or V (predicates 9 to
// 14), the dynamic flags a MAC sets.
bool Model::next_is_flag_predicated() const {
  bool ok = false;
  uint32_t lo = fetch16(pc, &ok);
  if (!ok || (lo & 3u) != 3u) return false;
  uint32_t hi = fetch16(pc + 2, &ok);
  if (!ok) return false;
  uint32_t insn = lo | (hi << 16);
  uint32_t opc = insn & 0x7fu;
  uint32_t pred = insn >> 28;
  bool ext = opc == 0x0bu || opc == 0x2bu || opc == 0x5bu || opc == 0x7bu;
  return ext && pred >= 9 && pred <= 14;
}

bool Model::intr_taken(uint32_t* cause, uint32_t* level) {
  if (!intr_pending_) return false;
  intr_pending_ = false;
  *cause = intr_cause_;
  *level = intr_level_;
  return true;
}

uint32_t Model::csr_peek(uint32_t addr) {
  uint32_t v = 0;
  if (!csr_read(addr, &v)) return 0;
  return v;
}

bool Model::csr_poke(uint32_t addr, uint32_t value) {
  uint32_t v = 0;
  if (bits(addr, 11, 10) == 3 || !csr_read(addr, &v)) return false;
  return csr_write(addr, value);
}

void Model::exec_csr(uint32_t insn, Commit* c) {
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t addr = bits(insn, 31, 20);
  uint32_t src = (funct3 & 4) ? rs1 : x[rs1];
  uint32_t op = funct3 & 3;
  bool do_write = (op == 1) || (rs1 != 0);
  // Privilege: addr[9:8] is the lowest mode allowed; addr[11:10] == 3 is read-only.
  if (bits(addr, 9, 8) > priv) illegal(insn);
  if (do_write && bits(addr, 11, 10) == 3) illegal(insn);
  // User-mode counters need their mcounteren bit.
  if (priv == kPrivU && (addr == 0xC00 || addr == 0xC80) && !(mcounteren & 1u)) illegal(insn);
  if (priv == kPrivU && (addr == 0xC02 || addr == 0xC82) && !(mcounteren & 4u)) illegal(insn);
  if (priv == kPrivU && ((addr & ~0x9fu) == 0xC00) && (addr & 0x1fu) >= 3 &&
      !((mcounteren >> (addr & 0x1fu)) & 1u)) {
    illegal(insn);
  }
  // fflags, frm and fcsr with FS = Off: illegal, read or write.
  if (addr >= 0x001 && addr <= 0x003 && fs_off()) illegal(insn);
  uint32_t old = 0;
  if (!csr_read(addr, &old)) illegal(insn);
  uint32_t nv = old;
  if (op == 1) nv = src;
  if (op == 2) nv = old | src;
  if (op == 3) nv = old & ~src;
  if (do_write) csr_write(addr, nv);
  write_x(rd, old, c);
}

// ---------------------------------------------------------------------------------------------
// Step
// ---------------------------------------------------------------------------------------------
Commit Model::step() {
  Commit c;
  c.pc = pc;
  uint32_t next_pc = pc;
  mcycle_written_ = false;
  minstret_written_ = false;
  fp_state_written_ = false;
  bool retired = false;
  try {
    bool ok = false;
    uint32_t lo = fetch16(pc, &ok);
    if (!ok) throw TrapException{kExcInstrAccess, pc};
    if ((lo & 3u) != 3u) {
      c.insn = lo;
      next_pc = pc + 2;
      execute16(lo, &c, &next_pc);
    } else {
      if (loop_end_cuts(pc)) {
        c.insn = lo;
        throw TrapException{kExcHwloopSetup, pc};
      }
      uint32_t hi = fetch16(pc + 2, &ok);
      if (!ok) throw TrapException{kExcInstrAccess, pc + 2};
      c.insn = lo | (hi << 16);
      if (loop_end_inside(pc)) throw TrapException{kExcHwloopSetup, pc};
      next_pc = pc + 4;
      execute32(c.insn, &c, &next_pc);
    }
    retired = true;
  } catch (const TrapException& t) {
    // A trapped instruction writes nothing: undo the register writes recorded so far.
    c.rd_addr = c.rd_wdata = c.rd2_addr = c.rd2_wdata = 0;
    c.frd_we = c.frd_addr = c.frd_wdata = 0;
    c.mem_addr = c.mem_rmask = c.mem_wmask = c.mem_wdata = 0;
    c.mem_rmask_hi = c.mem_rdata = c.mem_rdata_hi = 0;
    c.trap = 1;
    c.cause = t.cause;
    take_exception(t.cause, t.tval, c.pc);
    c.pc_next = pc;
  }
  csr_override_.clear();
  // W-cycle facts for the entry rule: an exception, a CSR, system, FENCE or loop-unit
  // instruction in W delays an entry to the next W cycle.
  uint32_t opc = c.insn & 0x7fu;
  bool loop_unit = opc == 0x7bu && ((c.insn >> 12) & 7u) >= 6u;
  // WFI lets the entry follow it in the same W cycle.
  bool wfi = (c.insn == 0x10500073u);
  if (c.trap || (opc == 0x73u && !wfi) || opc == 0x0fu || loop_unit) cyc_blocked_ = true;
  cyc_retired_ = true;
  started_ = true;
  cyc_last_mac_ = !c.trap && opc == 0x0bu && ((c.insn >> 12) & 7u) <= 1u;
  ++step_retired_;
  step_loop_end_ = false;
  // A counter written by the instruction holds the written value (the write takes effect after
  // the increment).
  if (!mcycle_written_) ++mcycle;
  if (retired) {
    if (!minstret_written_) ++minstret;
    // FS Dirty at the end of the W cycle of an instruction that wrote FP state; a CSR write
    // of mstatus in the same instruction is not an FP write, so its written FS stands.
    if (fp_state_written_) mstatus |= kMstatusFsMask;
    // Hardware loops: the end instruction of a body decrements the count when it retires and
    // branches back to the body start while the count was above one. Loop 0 is the inner loop.
    uint32_t seq_pc = next_pc;
    for (int i = 0; i < 2; ++i) {
      if (lp_count[i] != 0 && c.pc == lp_end[i]) {
        cyc_loop_end_ = true;
        step_loop_end_ = true;
        bool back = lp_count[i] > 1;
        --lp_count[i];
        if (back) {
          if (next_pc == seq_pc) next_pc = lp_start[i];
          break;
        }
      }
    }
    pc = next_pc;
    c.pc_next = pc;
  }
  return c;
}

// ---------------------------------------------------------------------------------------------
// 32-bit base instructions
// ---------------------------------------------------------------------------------------------
void Model::execute32(uint32_t insn, Commit* c, uint32_t* next_pc) {
  uint32_t opcode = bits(insn, 6, 0);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t rs1 = bits(insn, 19, 15);
  uint32_t rs2 = bits(insn, 24, 20);
  uint32_t funct7 = bits(insn, 31, 25);
  uint32_t a = x[rs1];
  uint32_t b = x[rs2];
  int32_t imm_i = sext(bits(insn, 31, 20), 12);
  int32_t imm_s = sext((bits(insn, 31, 25) << 5) | bits(insn, 11, 7), 12);
  int32_t imm_b = sext((bits(insn, 31, 31) << 12) | (bits(insn, 7, 7) << 11) |
                           (bits(insn, 30, 25) << 5) | (bits(insn, 11, 8) << 1),
                       13);
  uint32_t imm_u = insn & 0xfffff000u;
  int32_t imm_j = sext((bits(insn, 31, 31) << 20) | (bits(insn, 19, 12) << 12) |
                           (bits(insn, 20, 20) << 11) | (bits(insn, 30, 21) << 1),
                       21);
  switch (opcode) {
    case 0x37: write_x(rd, imm_u, c); break;
    case 0x17: write_x(rd, c->pc + imm_u, c); break;
    case 0x6F:
      write_x(rd, c->pc + 4, c);
      *next_pc = c->pc + imm_j;
      break;
    case 0x67:
      if (funct3 != 0) illegal(insn);
      *next_pc = (a + imm_i) & ~1u;
      write_x(rd, c->pc + 4, c);
      break;
    case 0x63: {
      bool t = false;
      switch (funct3) {
        case 0: t = a == b; break;
        case 1: t = a != b; break;
        case 4: t = (int32_t)a < (int32_t)b; break;
        case 5: t = (int32_t)a >= (int32_t)b; break;
        case 6: t = a < b; break;
        case 7: t = a >= b; break;
        default: illegal(insn);
      }
      if (t) *next_pc = c->pc + imm_b;
      break;
    }
    case 0x03: {
      uint32_t v = 0;
      uint32_t addr = a + imm_i;
      switch (funct3) {
        case 0: exec_load(addr, 1, false, c, &v); break;
        case 1: exec_load(addr, 2, false, c, &v); break;
        case 2: exec_load(addr, 4, false, c, &v); break;
        case 4: exec_load(addr, 1, true, c, &v); break;
        case 5: exec_load(addr, 2, true, c, &v); break;
        default: illegal(insn);
      }
      write_x(rd, v, c);
      break;
    }
    case 0x23: {
      uint32_t addr = a + imm_s;
      switch (funct3) {
        case 0: exec_store(addr, 1, b, c); break;
        case 1: exec_store(addr, 2, b, c); break;
        case 2: exec_store(addr, 4, b, c); break;
        default: illegal(insn);
      }
      break;
    }
    case 0x13: {
      uint32_t shamt = rs2;
      uint32_t v = 0;
      switch (funct3) {
        case 0: v = a + imm_i; break;
        case 2: v = (int32_t)a < imm_i; break;
        case 3: v = a < (uint32_t)imm_i; break;
        case 4: v = a ^ imm_i; break;
        case 6: v = a | imm_i; break;
        case 7: v = a & imm_i; break;
        case 1:
          if (funct7 != 0) illegal(insn);
          v = a << shamt;
          break;
        case 5:
          if (funct7 == 0x00) {
            v = a >> shamt;
          } else if (funct7 == 0x20) {
            v = (uint32_t)((int32_t)a >> shamt);
          } else {
            illegal(insn);
          }
          break;
      }
      write_x(rd, v, c);
      break;
    }
    case 0x33: {
      uint32_t v = 0;
      if (funct7 == 0x01) {
        int64_t sa = (int32_t)a;
        int64_t sb = (int32_t)b;
        uint64_t ua = a;
        uint64_t ub = b;
        switch (funct3) {
          case 0: v = a * b; break;
          case 1: v = (uint32_t)((uint64_t)(sa * sb) >> 32); break;
          case 2: v = (uint32_t)((uint64_t)(sa * (int64_t)ub) >> 32); break;
          case 3: v = (uint32_t)((ua * ub) >> 32); break;
          case 4:
            if (b == 0) {
              v = 0xffffffffu;
            } else if (a == 0x80000000u && b == 0xffffffffu) {
              v = a;
            } else {
              v = (uint32_t)((int32_t)a / (int32_t)b);
            }
            break;
          case 5: v = (b == 0) ? 0xffffffffu : a / b; break;
          case 6:
            if (b == 0) {
              v = a;
            } else if (a == 0x80000000u && b == 0xffffffffu) {
              v = 0;
            } else {
              v = (uint32_t)((int32_t)a % (int32_t)b);
            }
            break;
          case 7: v = (b == 0) ? a : a % b; break;
        }
      } else if (funct7 == 0x00) {
        switch (funct3) {
          case 0: v = a + b; break;
          case 1: v = a << (b & 31); break;
          case 2: v = (int32_t)a < (int32_t)b; break;
          case 3: v = a < b; break;
          case 4: v = a ^ b; break;
          case 5: v = a >> (b & 31); break;
          case 6: v = a | b; break;
          case 7: v = a & b; break;
        }
      } else if (funct7 == 0x20 && (funct3 == 0 || funct3 == 5)) {
        v = (funct3 == 0) ? a - b : (uint32_t)((int32_t)a >> (b & 31));
      } else {
        illegal(insn);
      }
      write_x(rd, v, c);
      break;
    }
    case 0x0F:
      // FENCE and FENCE.I: no architectural effect on a single hart with TCMs.
      if (funct3 != 0 && funct3 != 1) illegal(insn);
      break;
    case 0x73:
      if (funct3 == 0) {
        if (rd != 0 || rs1 != 0) illegal(insn);
        uint32_t f12 = bits(insn, 31, 20);
        if (f12 == 0x000) {
          throw TrapException{priv == kPrivM ? kExcEcallM : kExcEcallU, 0};
        } else if (f12 == 0x001) {
          throw TrapException{kExcBreakpoint, 0};
        } else if (f12 == 0x302) {
          do_mret(insn, next_pc);
        } else if (f12 == 0x105) {
          // WFI: retires; the wait for an interrupt is a timing matter.
        } else {
          illegal(insn);
        }
      } else if (funct3 == 4) {
        illegal(insn);
      } else {
        exec_csr(insn, c);
      }
      break;
    case 0x07:
    case 0x27:
    case 0x43:
    case 0x47:
    case 0x4B:
    case 0x4F:
    case 0x53:
      if (fs_off()) illegal(insn);
      exec_fp(insn, c);
      break;
    case 0x0B: exec_custom0(insn, c); break;
    case 0x2B: exec_custom1(insn, c); break;
    case 0x5B: exec_custom2(insn, c); break;
    case 0x7B: exec_custom3(insn, c); break;
    default: illegal(insn);
  }
}

// ---------------------------------------------------------------------------------------------
// 16-bit instructions (RV32C with F: C.FLW, C.FSW, C.FLWSP, C.FSWSP)
// ---------------------------------------------------------------------------------------------
void Model::execute16(uint32_t insn, Commit* c, uint32_t* next_pc) {
  uint32_t op = insn & 3u;
  uint32_t funct3 = bits(insn, 15, 13);
  uint32_t rd = bits(insn, 11, 7);
  uint32_t rs2 = bits(insn, 6, 2);
  uint32_t rdp = 8 + bits(insn, 4, 2);   // rd' / rs2'
  uint32_t rs1p = 8 + bits(insn, 9, 7);  // rs1' / rd'
  // Immediates
  uint32_t uimm_w = (bits(insn, 5, 5) << 6) | (bits(insn, 12, 10) << 3) | (bits(insn, 6, 6) << 2);
  int32_t imm6 = sext((bits(insn, 12, 12) << 5) | bits(insn, 6, 2), 6);
  if (op == 0) {
    switch (funct3) {
      case 0: {  // C.ADDI4SPN
        uint32_t nz = (bits(insn, 10, 7) << 6) | (bits(insn, 12, 11) << 4) |
                      (bits(insn, 5, 5) << 3) | (bits(insn, 6, 6) << 2);
        if (nz == 0) illegal(insn);
        write_x(rdp, x[2] + nz, c);
        break;
      }
      case 2: {  // C.LW
        uint32_t v = 0;
        exec_load(x[rs1p] + uimm_w, 4, false, c, &v);
        write_x(rdp, v, c);
        break;
      }
      case 3: {  // C.FLW
        if (fs_off()) illegal(insn);
        uint32_t v = 0;
        exec_load(x[rs1p] + uimm_w, 4, true, c, &v);
        write_f(rdp, v, c);
        break;
      }
      case 6: exec_store(x[rs1p] + uimm_w, 4, x[rdp], c); break;  // C.SW
      case 7:  // C.FSW
        if (fs_off()) illegal(insn);
        exec_store(x[rs1p] + uimm_w, 4, f[rdp], c);
        break;
      default: illegal(insn);  // C.FLD, C.FSD and reserved
    }
  } else if (op == 1) {
    switch (funct3) {
      case 0: write_x(rd, x[rd] + imm6, c); break;  // C.ADDI (C.NOP, hints)
      case 1:                                       // C.JAL
      case 5: {                                     // C.J
        int32_t off = sext((bits(insn, 12, 12) << 11) | (bits(insn, 8, 8) << 10) |
                               (bits(insn, 10, 9) << 8) | (bits(insn, 6, 6) << 7) |
                               (bits(insn, 7, 7) << 6) | (bits(insn, 2, 2) << 5) |
                               (bits(insn, 11, 11) << 4) | (bits(insn, 5, 3) << 1),
                           12);
        if (funct3 == 1) write_x(1, c->pc + 2, c);
        *next_pc = c->pc + off;
        break;
      }
      case 2: write_x(rd, (uint32_t)imm6, c); break;  // C.LI
      case 3:
        if (rd == 2) {  // C.ADDI16SP
          int32_t nz = sext((bits(insn, 12, 12) << 9) | (bits(insn, 4, 3) << 7) |
                                (bits(insn, 5, 5) << 6) | (bits(insn, 2, 2) << 5) |
                                (bits(insn, 6, 6) << 4),
                            10);
          if (nz == 0) illegal(insn);
          write_x(2, x[2] + nz, c);
        } else {  // C.LUI
          if (imm6 == 0) illegal(insn);
          write_x(rd, (uint32_t)imm6 << 12, c);
        }
        break;
      case 4: {
        uint32_t f2 = bits(insn, 11, 10);
        uint32_t shamt = bits(insn, 6, 2);
        uint32_t v = x[rs1p];
        if (f2 == 0 || f2 == 1) {  // C.SRLI, C.SRAI
          if (bits(insn, 12, 12)) illegal(insn);
          v = (f2 == 0) ? v >> shamt : (uint32_t)((int32_t)v >> shamt);
        } else if (f2 == 2) {  // C.ANDI
          v &= (uint32_t)imm6;
        } else {
          if (bits(insn, 12, 12)) illegal(insn);  // C.SUBW, C.ADDW and reserved
          uint32_t s = x[rdp];
          switch (bits(insn, 6, 5)) {
            case 0: v = v - s; break;
            case 1: v = v ^ s; break;
            case 2: v = v | s; break;
            case 3: v = v & s; break;
          }
        }
        write_x(rs1p, v, c);
        break;
      }
      case 6:
      case 7: {  // C.BEQZ, C.BNEZ
        int32_t off = sext((bits(insn, 12, 12) << 8) | (bits(insn, 6, 5) << 6) |
                               (bits(insn, 2, 2) << 5) | (bits(insn, 11, 10) << 3) |
                               (bits(insn, 4, 3) << 1),
                           9);
        bool t = (funct3 == 6) ? (x[rs1p] == 0) : (x[rs1p] != 0);
        if (t) *next_pc = c->pc + off;
        break;
      }
    }
  } else {  // op == 2
    uint32_t uimm_lwsp = (bits(insn, 3, 2) << 6) | (bits(insn, 12, 12) << 5) |
                         (bits(insn, 6, 4) << 2);
    uint32_t uimm_swsp = (bits(insn, 8, 7) << 6) | (bits(insn, 12, 9) << 2);
    switch (funct3) {
      case 0:  // C.SLLI
        if (bits(insn, 12, 12)) illegal(insn);
        write_x(rd, x[rd] << rs2, c);
        break;
      case 2: {  // C.LWSP
        if (rd == 0) illegal(insn);
        uint32_t v = 0;
        exec_load(x[2] + uimm_lwsp, 4, false, c, &v);
        write_x(rd, v, c);
        break;
      }
      case 3: {  // C.FLWSP
        if (fs_off()) illegal(insn);
        uint32_t v = 0;
        exec_load(x[2] + uimm_lwsp, 4, true, c, &v);
        write_f(rd, v, c);
        break;
      }
      case 4:
        if (!bits(insn, 12, 12)) {
          if (rs2 == 0) {  // C.JR
            if (rd == 0) illegal(insn);
            *next_pc = x[rd] & ~1u;
          } else {  // C.MV
            write_x(rd, x[rs2], c);
          }
        } else {
          if (rs2 == 0 && rd == 0) {  // C.EBREAK
            throw TrapException{kExcBreakpoint, 0};
          } else if (rs2 == 0) {  // C.JALR
            uint32_t t = x[rd] & ~1u;
            write_x(1, c->pc + 2, c);
            *next_pc = t;
          } else {  // C.ADD
            write_x(rd, x[rd] + x[rs2], c);
          }
        }
        break;
      case 6: exec_store(x[2] + uimm_swsp, 4, x[rs2], c); break;  // C.SWSP
      case 7:  // C.FSWSP
        if (fs_off()) illegal(insn);
        exec_store(x[2] + uimm_swsp, 4, f[rs2], c);
        break;
      default: illegal(insn);  // C.FLDSP, C.FSDSP
    }
  }
}

}  // namespace od

// ---------------------------------------------------------------------------------------------
// DPI-C functions
// ---------------------------------------------------------------------------------------------
namespace {
od::Model g_model;
bool g_ready = false;
od::Commit g_last;  // the commit of the last od_model_step
}  // namespace

extern "C" {

int od_model_init(const char* elf_path, int config) {
  g_ready = false;
  if (g_model.init(config) != 0) return 1;
  if (elf_path != nullptr && elf_path[0] != 0 && g_model.load_elf(elf_path) != 0) return 1;
  g_ready = true;
  return 0;
}

void od_model_set_dsp_planned_forms(int on) { g_model.dsp_planned_forms = on != 0; }

int od_model_load_elf(const char* elf_path) {
  if (!g_ready) return 1;
  return g_model.load_elf(elf_path);
}

int od_model_step(unsigned int* pc, unsigned int* insn, unsigned int* rd_addr,
                  unsigned int* rd_wdata, unsigned int* rd2_addr, unsigned int* rd2_wdata,
                  unsigned int* frd_we, unsigned int* frd_addr, unsigned int* frd_wdata,
                  unsigned int* mem_addr, unsigned int* mem_rmask, unsigned int* mem_wmask,
                  unsigned int* mem_wdata, unsigned int* trap, unsigned int* pc_next) {
  if (!g_ready) return 1;
  od::Commit c = g_model.step();
  g_last = c;
  *pc = c.pc;
  *insn = c.insn;
  *rd_addr = c.rd_addr;
  *rd_wdata = c.rd_wdata;
  *rd2_addr = c.rd2_addr;
  *rd2_wdata = c.rd2_wdata;
  *frd_we = c.frd_we;
  *frd_addr = c.frd_addr;
  *frd_wdata = c.frd_wdata;
  *mem_addr = c.mem_addr;
  *mem_rmask = c.mem_rmask;
  *mem_wmask = c.mem_wmask;
  *mem_wdata = c.mem_wdata;
  *trap = c.trap;
  *pc_next = c.pc_next;
  return 0;
}

void od_model_last_mem(unsigned int* mem_rmask_hi, unsigned int* mem_rdata,
                       unsigned int* mem_rdata_hi) {
  *mem_rmask_hi = g_last.mem_rmask_hi;
  *mem_rdata = g_last.mem_rdata;
  *mem_rdata_hi = g_last.mem_rdata_hi;
}

void od_model_set_csr(unsigned int addr, unsigned int value) {
  g_model.set_csr_override(addr & 0xfffu, value);
}

void od_model_set_reg(unsigned int rd, unsigned int value) {
  // the debugger's register write and the design's counter values: V(xk) = 0
  if (rd != 0 && rd < 32) {
    g_model.x[rd] = value;
    g_model.xv &= ~(1u << rd);
  }
}

unsigned int od_model_read_mem(unsigned int addr) { return g_model.read_mem32(addr); }

void od_model_write_mem(unsigned int addr, unsigned int value) {
  g_model.write_mem32(addr, value);
}

unsigned int od_model_bus_errors(void) { return g_model.bus_errors; }
unsigned int od_model_bus_errors_unreported(void) { return g_model.bus_errors_unreported(); }

void od_model_raise_irq(unsigned int cause) { g_model.raise_irq(cause); }

void od_model_set_irq_level(unsigned int level) { g_model.set_irq_level(level); }


namespace {
std::string g_error;
}  // namespace

int od_model_cycle(unsigned int sync_lo, unsigned int sync_hi, unsigned int entry,
                   unsigned int halted, unsigned int serial_wait, unsigned int rd_req,
                   unsigned int rd_addr, unsigned int mispredict, unsigned int mispredict_pc,
                   unsigned int lb_fill, unsigned int bus_err, unsigned int bus_err_addr) {
  if (!g_ready) return 1;
  od::Model::CycleIn in;
  in.sync = (uint64_t)sync_lo | ((uint64_t)sync_hi << 32);
  in.entry = entry != 0;
  in.halted = halted != 0;
  in.serial_wait = serial_wait != 0;
  in.rd_req = rd_req != 0;
  in.rd_addr = rd_addr;
  in.mispredict = mispredict != 0;
  in.mispredict_pc = mispredict_pc;
  in.lb_fill = lb_fill != 0;
  in.bus_err = bus_err != 0;
  in.bus_err_addr = bus_err_addr;
  return g_model.cycle(in, &g_error) ? 0 : 1;
}

unsigned int od_model_corner_count(unsigned int id) {
  return (id < (unsigned)od::Model::kCorners) ? (unsigned)g_model.corner[id] : 0u;
}

int od_model_intr_taken(unsigned int* cause, unsigned int* level) {
  uint32_t c = 0;
  uint32_t l = 0;
  if (!g_model.intr_taken(&c, &l)) return 0;
  *cause = c;
  *level = l;
  return 1;
}

const char* od_model_error(void) { return g_error.c_str(); }

void od_model_set_freg(unsigned int rd, unsigned int value) {
  if (rd < 32) g_model.f[rd] = value;
}

unsigned int od_model_get_reg(unsigned int r) { return (r < 32) ? g_model.x[r] : 0; }

unsigned int od_model_get_pc(void) { return g_model.pc; }

unsigned int od_model_get_freg(unsigned int r) { return (r < 32) ? g_model.f[r] : 0; }

unsigned int od_model_get_csr(unsigned int addr) { return g_model.csr_peek(addr & 0xfffu); }

int od_model_write_csr(unsigned int addr, unsigned int value) {
  return g_model.csr_poke(addr & 0xfffu, value) ? 1 : 0;
}

unsigned int od_model_get_acc_lo(unsigned int a) {
  return (a < 4) ? (uint32_t)(uint64_t)g_model.acc[a] : 0;
}

unsigned int od_model_get_acc_hi(unsigned int a) {
  return (a < 4) ? (uint32_t)(((uint64_t)g_model.acc[a] >> 32) & 0xffu) : 0;
}

unsigned int od_model_get_ptr(unsigned int field, unsigned int p) {
  if (p >= 8) return 0;
  switch (field) {
    case 0: return g_model.ptr_p[p];
    case 1: return g_model.ptr_m[p];
    case 2: return g_model.ptr_b[p];
    case 3: return g_model.ptr_l[p];
    case 4: return g_model.ptr_mode[p];
    default: return 0;
  }
}

void od_model_set_ptr(unsigned int field, unsigned int p, unsigned int value) {
  if (p >= 8) return;
  switch (field) {
    case 0: g_model.ptr_p[p] = value; break;
    case 1: g_model.ptr_m[p] = value; break;
    case 2: g_model.ptr_b[p] = value; break;
    case 3: g_model.ptr_l[p] = value; break;
    case 4: g_model.ptr_mode[p] = ((value & 3u) == 3u) ? 0u : (value & 3u); break;
    default: break;
  }
}

int od_model_elf_symbol(const char* name, unsigned int* value) {
  uint32_t v = 0;
  if (!g_model.symbol(name, &v)) return 0;
  *value = v;
  return 1;
}

}  // extern "C"
