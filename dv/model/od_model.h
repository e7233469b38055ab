// od_model: transaction-level reference model of the Omaha-DSP programmer's model.
//
// One instruction per call: RV32I, M, C, F, Zicsr, machine and user modes, precise traps, and
// the DSP extension (predicates, branch file, accumulators, packed SIMD, pointer registers and
// addressing modes, two nested hardware loops). Written from the specification: the RISC-V
// unprivileged and privileged specifications and the Omaha-DSP programmer's model. No timing:
// the loop buffer and the pipeline are invisible here.
//
// The C functions below form the DPI-C interface of the testbench scoreboard (see
// od_model_dpi.svh for the matching SystemVerilog imports).
#ifndef OD_MODEL_H_
#define OD_MODEL_H_

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Loads the ELF file into the model memory of configuration config (0 npu-control,
// 1 sensor-hub) and resets the hart: pc = 0x8000_0000, machine mode. Returns 0 on success.
int od_model_init(const char* elf_path, int config);
// Executes the custom-0 forms specified as not built in this release (Model::dsp_planned_forms).
void od_model_set_dsp_planned_forms(int on);

// Loads an ELF file into the memory of the current configuration without a reset. 0 on success.
int od_model_load_elf(const char* elf_path);

// Executes one instruction, or takes the trap it raises (trap = 1, pc_next = handler).
// Returns 0, or nonzero on an internal model error (model not initialised).
int od_model_step(unsigned int* pc, unsigned int* insn, unsigned int* rd_addr,
                  unsigned int* rd_wdata, unsigned int* rd2_addr, unsigned int* rd2_wdata,
                  unsigned int* frd_we, unsigned int* frd_addr, unsigned int* frd_wdata,
                  unsigned int* mem_addr, unsigned int* mem_rmask, unsigned int* mem_wmask,
                  unsigned int* mem_wdata, unsigned int* trap, unsigned int* pc_next);

// The memory fields of the last od_model_step that the step's outputs do not carry: the
// requested bytes of the word after mem_addr (a load that runs past its word; 0 otherwise)
// and the load's two words as read (load-store unit page, RVFI convention).
void od_model_last_mem(unsigned int* mem_rmask_hi, unsigned int* mem_rdata,
                       unsigned int* mem_rdata_hi);

// Overrides the value that a CSR read returns during the next instruction only.
void od_model_set_csr(unsigned int addr, unsigned int value);

// Overrides an integer register (x0 stays zero).
void od_model_set_reg(unsigned int rd, unsigned int value);

// 32-bit read of the model memory at addr & ~3 (0 outside the TCMs and the AXI memory).
unsigned int od_model_read_mem(unsigned int addr);

// 32-bit write of the model memory at addr & ~3 (TCMs and the AXI memory; ignored elsewhere):
// the testbench gives the model the design's initial content of memory the ELF file does not
// cover, which the specification leaves undefined after reset.
void od_model_write_mem(unsigned int addr, unsigned int value);

// Stores so far that the AXI memory answers with an error (imprecise bus errors).
unsigned int od_model_bus_errors(void);

// Of those, the stores whose bus-error pulse from the bus interface unit has not come.
unsigned int od_model_bus_errors_unreported(void);

// Takes interrupt cause before the next instruction: mepc = next pc,
// mcause = 0x8000_0000 | cause, MPIE = MIE, MPP = mode, mode = M,
// pc = mtvec base (direct) or base + 4 * cause (vectored). A source of the interrupt
// controller (cause >= 32) leaves MIE unchanged and pushes a shadow-stack frame (running
// level set to the level given by od_model_set_irq_level; the frame holds the hardware-loop
// registers, which then all read 0: both loops inactive in the handler, until the MRET that
// pops the frame restores them); with the shadow stack full it takes EXC_SHADOW_OVERFLOW
// instead (mtval = 0, loops unchanged). Any other cause clears MIE.
void od_model_raise_irq(unsigned int cause);


// Effective priority of the next interrupt entry (od_model_raise_irq).
void od_model_set_irq_level(unsigned int level);

// One clk_i cycle of the interrupt controller model, called after the instructions that left
// W in that cycle have been stepped. sync_lo/sync_hi: the synchronized source inputs of the
// cycle; bus_err/bus_err_addr: the bus interface unit's failed-write pulse of the cycle and
// its address (it must be a store the model saw fail); entry: the design took an interrupt entry, a tail-chain or a shadow-stack overflow
// at W in this cycle; halted: the core is halted by the debug unit; serial_wait: an access
// outside the TCMs holds W (entries wait for it, outside the bound); rd_req/rd_addr: a read
// request on the controller's register port in this cycle. The model decides whether the
// entry is legal, which source and level it takes (and takes it before the next
// instruction), and whether a request it allows has waited past the specification's entry
// bound. Returns 0, or nonzero with a message in od_model_error().
int od_model_cycle(unsigned int sync_lo, unsigned int sync_hi, unsigned int entry,
                   unsigned int halted, unsigned int serial_wait, unsigned int rd_req,
                   unsigned int rd_addr, unsigned int mispredict, unsigned int mispredict_pc,
                   unsigned int lb_fill, unsigned int bus_err, unsigned int bus_err_addr);

// The interrupt entry the model took before the next instruction: returns 1 and the cause
// (0x8000_0000 | (32 + source)) and level once per entry, then 0.
int od_model_intr_taken(unsigned int* cause, unsigned int* level);

// Corner cases of the requirements seen so far (od_model_cycle), by index: 0 an interrupt
// entry in the W cycle of a loop's last body instruction while the loop buffer refills after a
// mispredict inside the body; 1 an entry between a MAC and the next instruction, an extension
// instruction predicated on a dynamic flag the MAC sets (the MAC retires, the predicated one
// replays after the return); 2 a morphing step of a pending source while a shadow-stack
// overflow or refill exception is handled; 3 a debug single step whose one instruction is a
// loop end; 4 (not a corner of the requirements, an event a test may require) an entry
// withdrawn by a late-arrival re-vector.
unsigned int od_model_corner_count(unsigned int id);

// Text of the last error of od_model_cycle.
const char* od_model_error(void);

// Overrides an FP register (the specification leaves the registers undefined after reset:
// the testbench gives the model the design's initial values).
void od_model_set_freg(unsigned int rd, unsigned int value);

unsigned int od_model_get_reg(unsigned int r);
unsigned int od_model_get_pc(void);

// Extra accessors for checks and the command-line driver.
unsigned int od_model_get_freg(unsigned int r);
// CSR value as an instruction in machine mode would read it (0 for an unknown address).
unsigned int od_model_get_csr(unsigned int addr);
// A debugger's CSR write (machine privilege, the CSR's write rules, nothing retires); 0 for an
// address that does not exist or is read-only.
int od_model_write_csr(unsigned int addr, unsigned int value);
// Accumulator a (0..3): low 32 bits, and bits [39:32] zero-extended.
unsigned int od_model_get_acc_lo(unsigned int a);
unsigned int od_model_get_acc_hi(unsigned int a);
// Pointer register p (0..7), field 0 p, 1 m, 2 b, 3 l, 4 mode (as PGET reads it); the set
// writes it as PSET..PMODE would (a debugger write).
unsigned int od_model_get_ptr(unsigned int field, unsigned int p);
void od_model_set_ptr(unsigned int field, unsigned int p, unsigned int value);
// Address of an ELF symbol of the last loaded file; returns 1 and writes *value when found.
int od_model_elf_symbol(const char* name, unsigned int* value);

#ifdef __cplusplus
}  // extern "C"
#endif

#ifdef __cplusplus
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "od_model_irq.h"

namespace od {

// One retired instruction or trap, as reported to the scoreboard.
struct Commit {
  uint32_t pc = 0;
  uint32_t insn = 0;  // 16-bit encodings in [15:0], upper half zero
  uint32_t rd_addr = 0;
  uint32_t rd_wdata = 0;
  uint32_t rd2_addr = 0;
  uint32_t rd2_wdata = 0;
  uint32_t frd_we = 0;
  uint32_t frd_addr = 0;
  uint32_t frd_wdata = 0;
  uint32_t mem_addr = 0;  // word aligned
  uint32_t mem_rmask = 0;
  // A load that runs past its word (load-store unit page, RVFI convention): the requested
  // bytes of the word at mem_addr + 4 (bit k: byte mem_addr + 4 + k), 0 otherwise; the two
  // words as read (meaningful in the bytes of their masks).
  uint32_t mem_rmask_hi = 0;
  uint32_t mem_rdata = 0;
  uint32_t mem_rdata_hi = 0;
  uint32_t mem_wmask = 0;
  uint32_t mem_wdata = 0;  // aligned in the 32-bit word
  uint32_t trap = 0;
  uint32_t pc_next = 0;
  uint32_t cause = 0;  // mcause of a trap (diagnostics)
};

// Synchronous exception raised while executing an instruction.
struct TrapException {
  uint32_t cause;
  uint32_t tval;
};

// Memory region of the configuration.
struct Region {
  uint32_t base = 0;
  uint32_t bytes = 0;
  std::vector<uint8_t> data;
  bool contains(uint32_t addr, uint32_t size) const {
    return addr >= base && (uint64_t)addr + size <= (uint64_t)base + bytes;
  }
};

// Exception causes (mcause).
enum : uint32_t {
  kExcInstrAccess = 1,
  kExcIllegal = 2,
  kExcBreakpoint = 3,
  kExcLoadMisaligned = 4,
  kExcLoadAccess = 5,
  kExcStoreMisaligned = 6,
  kExcStoreAccess = 7,
  kExcEcallU = 8,
  kExcEcallM = 11,
  kExcShadowOverflow = 24,
  kExcHwloopSetup = 25
};

// Interrupt controller sources enter with cause kIrqExtBase + source.
constexpr uint32_t kIrqExtBase = 32;
// Core-local peripheral region (interrupt controller registers), 32-bit accesses only.
constexpr uint32_t kPeriphBase = 0x80300000u;
constexpr uint32_t kPeriphBytes = 0x10000u;
// Memory behind the AXI master port in the testbench (the AXI slave agent's memory window):
// fetch, loads and stores there are normal memory accesses. Elsewhere outside the TCMs and the
// peripheral region the agent answers SLVERR: a fetch or a load takes an access fault, a store
// completes without a trap and raises the imprecise bus error (counted in bus_errors).
constexpr uint32_t kAxiMemBase = 0x90000000u;
constexpr uint32_t kAxiMemBytes = 0x10000u;
// Test device of the testbench's AXI map (written by the start-up code at the end of a
// program): stores complete with no effect, loads read 0.
constexpr uint32_t kTestDevBase = 0x00100000u;
constexpr uint32_t kTestDevBytes = 8u;
// Device window of the testbench's AXI memory agent (device attribute in the programmer's
// model): to the model it is memory that loads and stores reach, zero at reset.
constexpr uint32_t kAxiDevBase = 0xA0000000u;
constexpr uint32_t kAxiDevBytes = 0x1000u;
// Silent windows of the testbench's AXI memory agent: a read there is never answered, so a
// load takes the data-read timeout's load access fault (registers chapter, BUSTO); a write is
// answered SLVERR (an imprecise bus error, as outside every window). One window has the device
// attribute, one the memory attribute.
constexpr uint32_t kAxiSilentDevBase = 0xA0002000u;
constexpr uint32_t kAxiSilentMemBase = 0x98000000u;
constexpr uint32_t kAxiSilentBytes = 0x1000u;
// Late window of the agent (device attribute): reads answered kAxiLateLatency cycles after
// their AR with the data of the device window's first 4 KB, writes answered SLVERR. A load
// there takes the timeout's load access fault when BUSTO is below that latency.
constexpr uint32_t kAxiLateBase = 0xA0003000u;
constexpr uint32_t kAxiLateBytes = 0x1000u;
constexpr uint32_t kAxiLateLatency = 2000u;
// BUSTO (registers chapter): reset value Cfg.bus_timeout, a write below kBustoMin sets it.
constexpr uint32_t kBustoReset = 1024u;
constexpr uint32_t kBustoMin = 16u;
// LBCTL fields (registers chapter): LOCK [0] RW lock-on-fill, UNLOCK_ALL [1] W1 (reads 0),
// NOFILL [2] RW, LOCKED [23:16] RO. LOCKED counts the loop buffer's locked lines, which this
// model does not hold: it reads 0 here and the scoreboard takes the design's field.
constexpr uint32_t kLbctlLock = 0x1u;
constexpr uint32_t kLbctlNofill = 0x4u;
constexpr uint32_t kLbctlStored = kLbctlLock | kLbctlNofill;
// pmpcfg byte fields and address modes.
constexpr uint8_t kPmpR = 1, kPmpW = 2, kPmpX = 4, kPmpL = 0x80;
constexpr uint32_t kPmpOff = 0, kPmpTor = 1, kPmpNa4 = 2, kPmpNapot = 3;
// Shadow-stack frame: words of the SHWDATA window.
constexpr int kFrameWords = 19;
// Flag register of a predicate: 0..31 the integer register xk, kFlagRegAcc + k accumulator ak.
constexpr uint32_t kFlagRegAcc = 32;
// Dynamic flags of one register: Z [0], N [1], V [2].
enum : uint32_t { kDynZ = 1, kDynN = 2, kDynV = 4 };

// IEEE 754 exception flags in fflags order.
enum : uint32_t { kFlagNX = 1, kFlagUF = 2, kFlagOF = 4, kFlagDZ = 8, kFlagNV = 16 };

// Single-precision arithmetic with exact integer methods. Each function takes the rounding
// mode (0 RNE, 1 RTZ, 2 RDN, 3 RUP, 4 RMM), returns the result bits and ORs the raised flags
// into *flags. NaN results are the canonical NaN 0x7fc00000.
namespace fp {
uint32_t add(uint32_t a, uint32_t b, int rm, uint32_t* flags);
uint32_t sub(uint32_t a, uint32_t b, int rm, uint32_t* flags);
uint32_t mul(uint32_t a, uint32_t b, int rm, uint32_t* flags);
uint32_t div(uint32_t a, uint32_t b, int rm, uint32_t* flags);
uint32_t sqrt(uint32_t a, int rm, uint32_t* flags);
// a * b + c with one rounding; neg_prod negates the product, neg_add negates c.
uint32_t fma(uint32_t a, uint32_t b, uint32_t c, bool neg_prod, bool neg_add, int rm,
             uint32_t* flags);
uint32_t min(uint32_t a, uint32_t b, uint32_t* flags);
uint32_t max(uint32_t a, uint32_t b, uint32_t* flags);
uint32_t eq(uint32_t a, uint32_t b, uint32_t* flags);
uint32_t lt(uint32_t a, uint32_t b, uint32_t* flags);
uint32_t le(uint32_t a, uint32_t b, uint32_t* flags);
uint32_t classify(uint32_t a);
uint32_t to_i32(uint32_t a, int rm, uint32_t* flags);
uint32_t to_u32(uint32_t a, int rm, uint32_t* flags);
uint32_t from_i32(uint32_t v, int rm, uint32_t* flags);
uint32_t from_u32(uint32_t v, int rm, uint32_t* flags);
}  // namespace fp

// Architectural state and instruction semantics.
class Model {
 public:
  Model();
  int init(int config);
  int load_elf(const char* path);
  Commit step();
  void raise_irq(uint32_t cause);
  void set_irq_level(uint32_t level) { irq_level_ = level & 0xfu; }
  // Interrupt controller and trap-unit entry decision for one cycle (od_model_cycle).
  struct CycleIn {
    uint64_t sync = 0;
    bool entry = false;
    bool halted = false;
    bool serial_wait = false;  // an access outside the TCMs holds W
    bool rd_req = false;
    uint32_t rd_addr = 0;
    bool mispredict = false;  // a branch resolved mispredicted in E1, at mispredict_pc
    uint32_t mispredict_pc = 0;
    bool lb_fill = false;     // the loop buffer wrote a line
    bool bus_err = false;     // the bus interface unit's failed-write pulse
    uint32_t bus_err_addr = 0;
  };
  static constexpr int kCorners = 5;
  uint64_t corner[kCorners] = {};
  bool cycle(const CycleIn& in, std::string* err);
  bool intr_taken(uint32_t* cause, uint32_t* level);
  void set_csr_override(uint32_t addr, uint32_t value) { csr_override_[addr] = value; }
  uint32_t read_mem32(uint32_t addr) const;
  // Failing stores whose bus-error pulse has not come yet.
  unsigned int bus_errors_unreported() const { return (unsigned int)failed_stores_.size(); }
  void write_mem32(uint32_t addr, uint32_t value);
  uint32_t csr_peek(uint32_t addr);
  bool csr_poke(uint32_t addr, uint32_t value);
  // Dynamic flags (kDynZ, kDynN, kDynV) of flag register freg (kFlagRegAcc + k: ak).
  uint32_t reg_flags(uint32_t freg) const;
  bool symbol(const std::string& name, uint32_t* value) const;

  // Architectural state (public for the driver and DPI accessors).
  uint32_t x[32];
  uint32_t f[32];
  uint32_t pc;
  uint32_t priv;  // 3 machine, 0 user
  // Machine CSRs
  uint32_t mstatus;  // MIE [3], MPIE [7], MPP [12:11], MPRV [17]
  uint32_t mie;
  uint32_t mip;
  uint32_t mtvec;
  uint32_t mscratch;
  uint32_t mepc;
  uint32_t mcause;
  uint32_t mtval;
  uint32_t mcounteren;
  uint64_t mcycle;
  uint64_t minstret;
  // F
  uint32_t fflags;
  uint32_t frm;
  // DSP extension
  uint32_t sflags;        // f0..f7
  uint32_t xv;            // V of xk in bit k (bit 0 is 0); Z and N of xk follow x[k]
  uint32_t acc_flags[4];  // Z, N, V of each accumulator (kDynZ, kDynN, kDynV)
  uint32_t dspstat;       // SV [0], RND [2:1]
  int64_t acc[4];    // 40-bit values, sign-extended
  // The custom-0 forms the DSP extension chapter specifies as decoding as illegal in this
  // release (xop 1, 4, MULH.WQ, CMULR.HQ, CMULRJ.HQ, ACC.NORM, ACC.EXTV): false, the
  // chapter's status, makes them illegal instructions (cause 2); true executes them as
  // specified (od_iss --dsp-planned-forms, to check their programs against the operations).
  bool dsp_planned_forms = false;
  uint32_t ptr_p[8];
  uint32_t ptr_m[8];
  uint32_t ptr_b[8];
  uint32_t ptr_l[8];
  uint32_t ptr_mode[8];
  uint32_t lp_start[2];
  uint32_t lp_end[2];
  uint32_t lp_count[2];
  uint32_t lbctl;  // LBCTL.LOCK [0] and NOFILL [2]; LOCKED [23:16] reads 0
  // Shadow stack and running level
  struct Frame {
    uint32_t w[kFrameWords];
  };
  std::vector<Frame> shadow;  // index 0 is the oldest frame held
  uint32_t shadow_capacity;
  uint32_t sh_spilled;        // frames moved to software (SHSTAT.SPILLED)
  uint32_t busto;             // BUSTO.CYCLES: data-read timeout of the AXI master port
  uint32_t sh_ovf;            // an overflow or refill exception is being handled
  uint32_t sh_refill;         // it is a refill
  uint32_t sh_wsel;           // SHWSEL
  uint32_t sh_save[4];        // SH_SAVE: mepc, mcause, MPIE, MPP of the running handler
  uint32_t sh_hexc;           // SHSTAT.HEXC: saved by a synchronous exception in a handler
  uint32_t sh_xnest;          // SHSTAT.XNEST: exceptions taken while the state is saved
  uint32_t sh_xsat;           // SHSTAT.XSAT: an exception at XNEST = 15 was not counted
  uint32_t cur_level;         // running level, 5 bits: 0 thread mode, 16 + L level L
  uint32_t cur_id;            // source of the running handler

  int config_;
  Region itcm_;
  Region xdtcm_;
  Region ydtcm_;
  Region axi_;
  Region axidev_;
  // Physical memory protection (privileged architecture, PMP section): G = 0 (4-byte
  // granules), pmp_regions_ entries implemented of the 16 architectural ones.
  uint8_t pmpcfg_[16];
  uint32_t pmpaddr_[16];
  uint32_t pmp_regions_ = 0;
  // Event counters: the selects and mcountinhibit; the counters themselves are not predicted
  // (their reads take the design's value).
  uint32_t hpm_counters_ = 0;
  uint32_t hpm_event_[29] = {};
  uint32_t mcountinhibit_ = 0;
  uint32_t bus_errors = 0;   // stores answered with an error on the AXI master port
  uint32_t revectors = 0;    // late-arrival re-vectors taken

 private:
  void reset();
  void take_trap(uint32_t cause, uint32_t tval, bool interrupt, uint32_t epc);
  uint32_t fetch16(uint32_t addr, bool* ok) const;
  void execute32(uint32_t insn, Commit* c, uint32_t* next_pc);
  void execute16(uint32_t insn, Commit* c, uint32_t* next_pc);
  void exec_load(uint32_t addr, int size, bool is_unsigned, Commit* c, uint32_t* value);
  void exec_store(uint32_t addr, int size, uint32_t value, Commit* c);
  // RVFI memory fields of a load of size bytes at addr from a TCM or the AXI memory.
  void set_load_fields(uint32_t addr, int size, const Region& r, Commit* c) const;
  void exec_fp(uint32_t insn, Commit* c);
  void exec_csr(uint32_t insn, Commit* c);
  void exec_custom0(uint32_t insn, Commit* c);
  // The term T of a custom-0 accumulate form and how it meets the accumulator A.
  enum MacOp { kMacAdd = 0, kMacSub = 1, kMacSet = 2 };
  struct MacTerm {
    int64_t t = 0;
    MacOp op = kMacAdd;
    int64_t apply(int64_t acc_v) const {
      return op == kMacAdd ? acc_v + t : op == kMacSub ? acc_v - t : t;
    }
  };
  MacTerm mac_term(uint32_t insn, bool exact_q31) const;
  static int64_t exact_rule(int64_t e, bool saturating, bool* v);
  void exec_custom0_xop(uint32_t insn, Commit* c);
  void exec_acc_norm_extv(uint32_t insn, Commit* c);
  void exec_custom1(uint32_t insn, Commit* c);
  void exec_custom2(uint32_t insn, Commit* c);
  void exec_custom3(uint32_t insn, Commit* c);
  bool pred_true(uint32_t pred, uint32_t freg) const;
  void set_acc_flags(uint32_t k, int64_t value, bool v);
  void set_x_v(uint32_t rd, bool v);
  bool loop_end_cuts(uint32_t at) const;
  bool loop_end_inside(uint32_t at) const;
  uint32_t dspflags() const;
  void set_dspflags(uint32_t v);
  uint32_t ptr_update(int p, uint32_t esz) const;
  bool csr_read(uint32_t addr, uint32_t* value);
  bool csr_write(uint32_t addr, uint32_t value);
  void write_x(uint32_t rd, uint32_t value, Commit* c);
  void write_x2(uint32_t rd, uint32_t value, Commit* c);
  void write_f(uint32_t rd, uint32_t value, Commit* c);
  // FP state (programmer's model, FP state): F instructions and the fflags, frm and fcsr
  // CSRs are illegal with FS = Off; a retired write of FP state (an FP register, a non-zero
  // flag accrual, a CSR write of fflags, frm or fcsr) makes FS Dirty.
  bool fs_off() const;
  void accrue_fflags(uint32_t fl);
  bool fp_state_written_ = false;
  Region* data_region(uint32_t addr, uint32_t size);
  static bool in_periph(uint32_t addr) { return (addr & ~(kPeriphBytes - 1u)) == kPeriphBase; }
  bool in_tcm_map(uint32_t addr) const;  // ITCM, X or Y DTCM or the peripheral region
  // PMP: true when an access of size bytes at addr with permission bit perm (1 R, 2 W, 4 X)
  // is allowed in the current mode.
  bool pmp_allows(uint32_t addr, uint32_t size, uint32_t perm) const {
    return pmp_allows_priv(addr, size, perm, priv);
  }
  bool pmp_allows_priv(uint32_t addr, uint32_t size, uint32_t perm, uint32_t acc_priv) const;
  bool pmp_csr_read(uint32_t addr, uint32_t* value) const;
  bool hpm_csr_read(uint32_t addr, uint32_t* value) const;
  bool hpm_csr_write(uint32_t addr, uint32_t value);
  bool pmp_csr_write(uint32_t addr, uint32_t value);
  Frame make_frame() const;
  void restore_frame(const Frame& fr);
  uint32_t frame_word_mask(int word, uint32_t v) const;
  // Address of the handler of an interrupt entry of cause (controller source cause - 32).
  uint32_t irq_vector(uint32_t cause) const;
  uint32_t irq_handler_ = 0;    // the request's SRC_VEC.HANDLER, for the next entry
  bool irq_hwv_ = false;        // the request's SRC_VEC.HWV
  std::deque<uint32_t> failed_stores_;  // addresses of stores answered with an error
  void save_trap_state();
  // SAVED of the trap unit page: the running handler's trap state is held in SH_SAVE.
  bool trap_state_saved() const { return sh_ovf != 0 || sh_hexc != 0; }
  void take_exception(uint32_t cause, uint32_t tval, uint32_t epc);
  // Effective privilege of loads and stores: MPP when mstatus.MPRV = 1, else the mode.
  uint32_t ls_priv() const;
  void do_mret(uint32_t insn, uint32_t* next_pc);
  uint32_t irq_level_ = 0;
  // Interrupt controller model and the trap unit's entry state.
  IrqCtrl irq_;
  struct PeriphRead {
    uint32_t addr;   // request address (64-bit word of the register port)
    uint64_t cycle;  // response cycle: the state the read returns
  };
  std::deque<PeriphRead> periph_reads_;
  bool cyc_blocked_ = false;   // an exception, CSR, system or loop-unit instruction left W
  bool cyc_retired_ = false;   // an instruction left W in this cycle
  bool cyc_irq_ret_ = false;   // an interrupt-return MRET popped a frame in this cycle
  bool started_ = false;       // an instruction has retired since reset
  bool wait_first_ = false;    // entered; the handler's first instruction has not retired
  bool intr_pending_ = false;  // entry taken, not yet reported by intr_taken
  uint32_t intr_cause_ = 0;
  uint32_t intr_level_ = 0;
  bool run_active_ = false;    // the model's request has been continuously takeable
  uint64_t run_start_ = 0;
  uint32_t run_id_ = 0;
  uint32_t run_allow_ = 0;     // cycles the bound allows on top (CSR/system in W, wait)
  uint32_t periph_read(uint32_t addr);
  // Corner-case tracking.
  bool cyc_loop_end_ = false;     // a loop's last body instruction left W in this cycle
  bool cyc_last_mac_ = false;     // the youngest instruction that left W is a MAC
  uint64_t mispredict_cycle_ = 0; // last mispredict inside an active loop body
  bool mispredict_seen_ = false;
  bool fill_after_mispredict_ = false;
  bool halted_prev_ = false;
  uint32_t step_retired_ = 0;     // instructions retired since the last resume
  bool step_loop_end_ = false;
  bool next_is_flag_predicated() const;
  [[noreturn]] static void illegal(uint32_t insn);

  std::map<uint32_t, uint32_t> csr_override_;
  bool mcycle_written_ = false;    // the current instruction wrote mcycle(h)
  bool minstret_written_ = false;  // the current instruction wrote minstret(h)
  std::map<std::string, uint32_t> symbols_;
};

}  // namespace od
#endif  // __cplusplus

#endif  // OD_MODEL_H_
