// od_top_cmodel.cc: the core complex as an integrator drives it from C++: a Verilator model
// built without --timing, with --assert and -DOD_ASSERT_ON, of od_top (npu-control) or
// od_top_sensor_hub (OD_CMODEL_TOP names the model class, OD_CMODEL_INST od_top's instance
// path in VPI names), stepped as clock set, model evaluated, then the inputs driven after the
// edge and the model evaluated again. Both reset synchronizers of od_top start out of reset
// (their flops written through VPI before the resets fall, as the top-level testbench forces
// them), so that the resets fall with an edge from the random initial state. The program
// (+elf=PATH) is loaded into the ITCM and X DTCM RAM models through VPI (od_top_cmodel.vlt
// makes the arrays and the synchronizers public) while both resets are held; then the resets
// are released, fetch is enabled and the model runs until the program stores to tohost,
// counting retirements on rvfi_o. AXI, APB and interrupt inputs stay idle. Exit code 0 only
// when tohost is 1 (a pass), at least +min_retired=N instructions retired (default 1), the
// first retired instruction is at the boot address, and no assertion fired (Verilator stops
// the model at a failed assertion). +max_cycles=N bounds the run (default 100000 core cycles).
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "verilated.h"
#include "verilated_vpi.h"

#define OD_STR2(x) #x
#define OD_STR(x) OD_STR2(x)
#include OD_STR(OD_CMODEL_TOP.h)

extern "C" int od_tb_elf_load(const char* path);
extern "C" int od_tb_elf_word(uint32_t addr, uint32_t* data);
extern "C" unsigned int od_tb_elf_symbol(const char* name);

namespace {

constexpr uint32_t kBootAddr = 0x80000000u;
constexpr uint32_t kItcmBase = 0x80000000u;
constexpr uint32_t kXdtcmBase = 0x80100000u;
constexpr int kBanks = 2;
constexpr int kResetCycles = 10;
constexpr int kDbgRatio = 4;  // dbg_clk_i period in core cycles (100 MHz against 400 MHz)

// Bit positions of od_rvfi_t (od_pkg, "Retirement interface"): 528 bits, valid the MSB.
constexpr int kRvfiBits = 528;
constexpr int kValid = 527;
constexpr int kTrap = 430;
constexpr int kPcRdata = 208;
constexpr int kMemAddr = 144;
constexpr int kMemWmask = 136;
constexpr int kMemWdata = 72;

uint32_t field(const VlWide<(kRvfiBits + 31) / 32>& w, int lsb, int width) {
  uint64_t v = w[lsb / 32];
  if (lsb / 32 + 1 < (kRvfiBits + 31) / 32) v |= static_cast<uint64_t>(w[lsb / 32 + 1]) << 32;
  v >>= lsb % 32;
  return static_cast<uint32_t>(width == 32 ? v : v & ((1ull << width) - 1));
}

std::string plusarg(const char* name) {
  const char* v = Verilated::commandArgsPlusMatch(name);
  std::string s = v ? v : "";
  std::string key = std::string("+") + name;
  return s.rfind(key, 0) == 0 ? s.substr(key.size()) : "";
}

// Writes the 64-bit words of [base, base + bytes) that the ELF file covers into the two banks
// of a TCM (word w of bank b holds the TCM's 64-bit word w * banks + b); returns the count, or
// -1 when a RAM array is not found.
int load_tcm(const char* tcm, uint32_t base, uint32_t bytes) {
  vpiHandle bank[kBanks];
  for (int b = 0; b < kBanks; b++) {
    std::string name = std::string("TOP.") + OD_STR(OD_CMODEL_INST) + "." + tcm + ".gen_bank[" +
                       std::to_string(b) + "].u_ram.mem_q";
    bank[b] = vpi_handle_by_name(const_cast<char*>(name.c_str()), nullptr);
    if (!bank[b]) {
      std::fprintf(stderr, "[cmodel] no RAM array %s\n", name.c_str());
      return -1;
    }
  }
  int n = 0;
  for (uint32_t off = 0; off < bytes; off += 8) {
    uint32_t lo = 0;
    uint32_t hi = 0;
    int found = od_tb_elf_word(base + off, &lo);
    found |= od_tb_elf_word(base + off + 4, &hi);
    if (!found) continue;
    uint32_t dword = off / 8;
    vpiHandle word = vpi_handle_by_index(bank[dword % kBanks], static_cast<int>(dword / kBanks));
    if (!word) {
      std::fprintf(stderr, "[cmodel] %s word %u not found\n", tcm, dword);
      return -1;
    }
    s_vpi_vecval vec[2] = {{lo, 0}, {hi, 0}};
    s_vpi_value val;
    val.format = vpiVectorVal;
    val.value.vector = vec;
    vpi_put_value(word, &val, nullptr, vpiNoDelay);
    n++;
  }
  return n;
}

// Sets the flops of one of od_top's reset synchronizers to 1 (out of reset), so that its
// output falls with an edge when the reset is asserted, whatever the random initial state:
// Verilator models an asynchronous reset by its edge, and a synchronizer that starts at 0
// leaves the flops it resets at their random initial values until their first clock edge,
// where the assertions sampled there would see them (the top-level testbench does the same).
bool start_out_of_reset(const char* sync) {
  std::string name = std::string("TOP.") + OD_STR(OD_CMODEL_INST) + "." + sync + ".chain_q";
  vpiHandle h = vpi_handle_by_name(const_cast<char*>(name.c_str()), nullptr);
  if (!h) {
    std::fprintf(stderr, "[cmodel] no reset synchronizer %s\n", name.c_str());
    return false;
  }
  s_vpi_value val;
  val.format = vpiIntVal;
  val.value.integer = -1;
  vpi_put_value(h, &val, nullptr, vpiNoDelay);
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  auto top = std::make_unique<OD_CMODEL_TOP>(ctx.get());
  std::string elf = plusarg("elf=");
  uint64_t min_retired = plusarg("min_retired=").empty()
                             ? 1
                             : std::strtoull(plusarg("min_retired=").c_str(), nullptr, 0);
  uint64_t max_cycles = plusarg("max_cycles=").empty()
                            ? 100000
                            : std::strtoull(plusarg("max_cycles=").c_str(), nullptr, 0);
  if (elf.empty() || od_tb_elf_load(elf.c_str()) != 0) {
    std::fprintf(stderr, "[cmodel] missing or unreadable +elf=PATH\n");
    return 2;
  }
  uint32_t tohost = od_tb_elf_symbol("tohost");
  if (tohost == 0) {
    std::fprintf(stderr, "[cmodel] %s has no tohost symbol\n", elf.c_str());
    return 2;
  }
  static_assert(sizeof(top->rvfi_o[0]) == 4 * ((kRvfiBits + 31) / 32),
                "rvfi_o is not od_rvfi_t of 528 bits");

  // Inputs idle, both resets asserted with both clocks low.
  std::memset(&top->axi_mst_resp_i, 0, sizeof(top->axi_mst_resp_i));
  std::memset(&top->axi_slv_req_i, 0, sizeof(top->axi_slv_req_i));
  std::memset(&top->apb_req_i, 0, sizeof(top->apb_req_i));
  std::memset(&top->irq_i, 0, sizeof(top->irq_i));
  top->clk_i = 0;
  top->dbg_clk_i = 0;
  top->rst_ni = 1;
  top->dbg_rst_ni = 1;
  if (!start_out_of_reset("u_rst_sync_core") || !start_out_of_reset("u_rst_sync_dbg")) return 2;
  top->boot_addr_i = kBootAddr;
  top->fetch_enable_i = 0;
  top->eval();
  top->rst_ni = 0;
  top->dbg_rst_ni = 0;
  top->eval();

  uint64_t cycle = 0;
  uint64_t retired = 0;
  bool first_checked = false;
  bool done = false;
  uint32_t result = 0;
  int rc = 1;
  // One core cycle: rising clk_i edge, evaluate; inputs after the edge, evaluate; falling
  // edge (dbg_clk_i toggles there every kDbgRatio / 2 cycles), evaluate.
  auto cycle_step = [&](bool rst_n, bool fetch) {
    ctx->timeInc(1);
    top->clk_i = 1;
    top->eval();
    top->rst_ni = rst_n;
    top->dbg_rst_ni = rst_n;
    top->fetch_enable_i = fetch;
    top->eval();
    ctx->timeInc(1249);
    top->clk_i = 0;
    if (cycle % (kDbgRatio / 2) == 0) top->dbg_clk_i = !top->dbg_clk_i;
    top->eval();
    ctx->timeInc(1250);
    cycle++;
  };

  for (int k = 0; k < 2; k++) cycle_step(false, false);
  int itcm = load_tcm("u_itcm", kItcmBase, 1u << 20);
  int xdtcm = load_tcm("u_xdtcm", kXdtcmBase, 1u << 20);
  if (itcm <= 0 || xdtcm < 0) {
    std::fprintf(stderr, "[cmodel] program load failed (ITCM %d, X DTCM %d words)\n", itcm, xdtcm);
    return 2;
  }
  std::printf("[cmodel] %s: %d ITCM and %d X DTCM 64-bit words loaded, tohost %08x\n",
              elf.c_str(), itcm, xdtcm, tohost);
  for (int k = 0; k < kResetCycles; k++) cycle_step(false, false);

  while (!done && cycle < max_cycles && !ctx->gotFinish()) {
    cycle_step(true, true);
    for (int s = 0; s < 2 && !done; s++) {
      const auto& r = top->rvfi_o[s];
      if (!field(r, kValid, 1)) continue;
      retired++;
      if (!first_checked) {
        first_checked = true;
        if (field(r, kPcRdata, 32) != kBootAddr) {
          std::printf("[cmodel] FAIL: first retired pc %08x, not the boot address %08x\n",
                      field(r, kPcRdata, 32), kBootAddr);
          return 1;
        }
      }
      if (!field(r, kTrap, 1) && field(r, kMemWmask, 4) != 0 &&
          field(r, kMemAddr, 32) == tohost) {
        done = true;
        result = field(r, kMemWdata, 32);
      }
    }
  }
  top->final();
  std::printf("[cmodel] cycles=%llu retired=%llu tohost=%08x\n",
              static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(retired),
              result);
  if (!done) {
    std::printf("[cmodel] FAIL: no store to tohost within %llu cycles\n",
                static_cast<unsigned long long>(max_cycles));
  } else if (result != 1) {
    std::printf("[cmodel] FAIL: the program reported failure code %u\n", result >> 1);
  } else if (retired < min_retired) {
    std::printf("[cmodel] FAIL: %llu instructions retired, fewer than %llu\n",
                static_cast<unsigned long long>(retired),
                static_cast<unsigned long long>(min_retired));
  } else {
    std::printf("[cmodel] PASS\n");
    rc = 0;
  }
  return rc;
}
