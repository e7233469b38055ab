// od_iss: command-line driver of the reference model.
//
//   od_iss PROG.elf [--config N] [--max-insns N] [--trace FILE] [--dsp-planned-forms]
//
// Runs the program from 0x8000_0000 until it stores to the ELF symbol tohost (riscv-tests
// convention) or the instruction limit is reached, and writes one commit line per retired or
// trapped instruction: "PC INSN" in hex, then "xN=VALUE" for each integer register written,
// "fN=VALUE" for an FP register written, and "trap" for an instruction that trapped.
// Exit status: 0 when tohost = 1 (pass), 1 for any other tohost value, 2 on an error or when
// the instruction limit is reached.
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "od_model.h"

namespace {

void usage() {
  std::fprintf(stderr, "usage: od_iss PROG.elf [--config N] [--max-insns N] [--trace FILE]"
                       " [--dsp-planned-forms]\n");
}

}  // namespace

int main(int argc, char** argv) {
  const char* elf = nullptr;
  const char* trace_path = nullptr;
  int config = 0;
  bool planned = false;
  unsigned long long max_insns = 10000000ull;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a == "--config" && i + 1 < argc) {
      config = std::atoi(argv[++i]);
    } else if (a == "--max-insns" && i + 1 < argc) {
      max_insns = std::strtoull(argv[++i], nullptr, 0);
    } else if (a == "--trace" && i + 1 < argc) {
      trace_path = argv[++i];
    } else if (a == "--dsp-planned-forms") {
      planned = true;  // the custom-0 forms the chapter makes illegal in this release
    } else if (a[0] != '-' && elf == nullptr) {
      elf = argv[i];
    } else {
      usage();
      return 2;
    }
  }
  if (elf == nullptr) {
    usage();
    return 2;
  }
  od_model_set_dsp_planned_forms(planned ? 1 : 0);
  if (od_model_init(elf, config) != 0) {
    std::fprintf(stderr, "od_iss: cannot load %s for configuration %d\n", elf, config);
    return 2;
  }
  unsigned int tohost = 0;
  if (!od_model_elf_symbol("tohost", &tohost)) {
    std::fprintf(stderr, "od_iss: %s has no symbol tohost\n", elf);
    return 2;
  }
  FILE* trace = nullptr;
  if (trace_path != nullptr) {
    trace = std::fopen(trace_path, "w");
    if (trace == nullptr) {
      std::fprintf(stderr, "od_iss: cannot write %s\n", trace_path);
      return 2;
    }
  }
  unsigned long long n = 0;
  int status = 2;
  unsigned int result = 0;
  while (n < max_insns) {
    unsigned int pc, insn, rd_addr, rd_wdata, rd2_addr, rd2_wdata, frd_we, frd_addr, frd_wdata;
    unsigned int mem_addr, mem_rmask, mem_wmask, mem_wdata, trap, pc_next;
    if (od_model_step(&pc, &insn, &rd_addr, &rd_wdata, &rd2_addr, &rd2_wdata, &frd_we,
                      &frd_addr, &frd_wdata, &mem_addr, &mem_rmask, &mem_wmask, &mem_wdata,
                      &trap, &pc_next) != 0) {
      std::fprintf(stderr, "od_iss: model error\n");
      break;
    }
    ++n;
    if (trace != nullptr) {
      std::fprintf(trace, "%08x %08x", pc, insn);
      if (rd_addr != 0) std::fprintf(trace, " x%u=%08x", rd_addr, rd_wdata);
      if (rd2_addr != 0) std::fprintf(trace, " x%u=%08x", rd2_addr, rd2_wdata);
      if (frd_we != 0) std::fprintf(trace, " f%u=%08x", frd_addr, frd_wdata);
      if (trap != 0) std::fprintf(trace, " trap");
      std::fprintf(trace, "\n");
    }
    if (mem_wmask != 0 && mem_addr == (tohost & ~3u)) {
      result = od_model_read_mem(tohost);
      status = (result == 1) ? 0 : 1;
      break;
    }
  }
  if (trace != nullptr) std::fclose(trace);
  if (status == 2) {
    std::printf("od_iss: no store to tohost after %llu instructions\n", n);
  } else {
    std::printf("od_iss: tohost = 0x%08x after %llu instructions: %s\n", result, n,
                status == 0 ? "PASS" : "FAIL");
  }
  return status;
}
