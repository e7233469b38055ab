// od_tb_elf.cc: ELF program loader of the Omaha-DSP testbench, called over DPI-C.
//
// Reads a 32-bit little-endian RISC-V ELF executable, keeps the bytes of every PT_LOAD
// segment by physical address (the file image; the zero-filled tail of a segment is kept as
// zeros) and the symbol table. The testbench asks for 32-bit words to write into the TCM RAM
// models before reset is released, and for the address of tohost.
//
//   int          od_tb_elf_load(const char* path)                 0 on success
//   int          od_tb_elf_word(uint32_t addr, uint32_t* data)    1 if any byte is loaded
//   unsigned int od_tb_elf_symbol(const char* name)               0 if absent
//   unsigned int od_tb_elf_entry()                                entry point
//   unsigned int od_tb_elf_unplaced(base0, bytes0, ... base3, bytes3)
//                the first loaded address outside the four regions (a region of 0 bytes
//                is none), and 1 in *count with the number of such bytes; 0 and 0 if none
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>
#include <map>
#include <string>
#include <vector>

#include "svdpi.h"

namespace {

struct ElfImage {
  std::map<uint32_t, uint8_t> bytes;
  std::map<std::string, uint32_t> symbols;
  uint32_t entry = 0;
};

ElfImage g_image;

uint32_t rd16(const std::vector<uint8_t>& f, size_t off) {
  return static_cast<uint32_t>(f[off]) | (static_cast<uint32_t>(f[off + 1]) << 8);
}

uint32_t rd32(const std::vector<uint8_t>& f, size_t off) {
  return rd16(f, off) | (rd16(f, off + 2) << 16);
}

constexpr uint32_t kPtLoad = 1;
constexpr uint32_t kShtSymtab = 2;
constexpr uint32_t kEmRiscv = 243;

}  // namespace

extern "C" unsigned int od_tb_elf_unplaced(uint32_t base0, uint32_t bytes0, uint32_t base1,
                                           uint32_t bytes1, uint32_t base2, uint32_t bytes2,
                                           uint32_t base3, uint32_t bytes3, uint32_t* count) {
  const uint32_t base[4] = {base0, base1, base2, base3};
  const uint32_t bytes[4] = {bytes0, bytes1, bytes2, bytes3};
  uint32_t first = 0;
  *count = 0;
  for (const auto& kv : g_image.bytes) {
    bool placed = false;
    for (int r = 0; r < 4; ++r) {
      if (kv.first - base[r] < bytes[r]) placed = true;
    }
    if (!placed) {
      if (*count == 0) first = kv.first;
      ++*count;
    }
  }
  return first;
}

extern "C" int od_tb_elf_load(const char* path) {
  g_image = ElfImage();
  std::ifstream in(path, std::ios::binary);
  if (!in) {
    std::fprintf(stderr, "od_tb_elf: cannot open %s\n", path);
    return 1;
  }
  std::vector<uint8_t> f((std::istreambuf_iterator<char>(in)), std::istreambuf_iterator<char>());
  if (f.size() < 52 || std::memcmp(f.data(), "\x7f" "ELF", 4) != 0) {
    std::fprintf(stderr, "od_tb_elf: %s is not an ELF file\n", path);
    return 1;
  }
  if (f[4] != 1 || f[5] != 1) {
    std::fprintf(stderr, "od_tb_elf: %s is not a 32-bit little-endian ELF file\n", path);
    return 1;
  }
  if (rd16(f, 18) != kEmRiscv) {
    std::fprintf(stderr, "od_tb_elf: %s is not a RISC-V ELF file\n", path);
    return 1;
  }
  g_image.entry = rd32(f, 24);
  const uint32_t phoff = rd32(f, 28);
  const uint32_t shoff = rd32(f, 32);
  const uint32_t phentsize = rd16(f, 42);
  const uint32_t phnum = rd16(f, 44);
  const uint32_t shentsize = rd16(f, 46);
  const uint32_t shnum = rd16(f, 48);

  for (uint32_t i = 0; i < phnum; ++i) {
    const size_t ph = phoff + static_cast<size_t>(i) * phentsize;
    if (ph + 32 > f.size()) {
      std::fprintf(stderr, "od_tb_elf: %s: program header %u out of the file\n", path, i);
      return 1;
    }
    if (rd32(f, ph) != kPtLoad) continue;
    const uint32_t offset = rd32(f, ph + 4);
    const uint32_t paddr = rd32(f, ph + 12);
    const uint32_t filesz = rd32(f, ph + 16);
    const uint32_t memsz = rd32(f, ph + 20);
    if (static_cast<size_t>(offset) + filesz > f.size()) {
      std::fprintf(stderr, "od_tb_elf: %s: segment %u out of the file\n", path, i);
      return 1;
    }
    for (uint32_t b = 0; b < filesz; ++b) g_image.bytes[paddr + b] = f[offset + b];
    for (uint32_t b = filesz; b < memsz; ++b) g_image.bytes[paddr + b] = 0;
  }

  // Symbol table: SHT_SYMTAB with its string table in the linked section.
  for (uint32_t i = 0; i < shnum; ++i) {
    const size_t sh = shoff + static_cast<size_t>(i) * shentsize;
    if (sh + 40 > f.size()) break;
    if (rd32(f, sh + 4) != kShtSymtab) continue;
    const uint32_t sym_off = rd32(f, sh + 16);
    const uint32_t sym_size = rd32(f, sh + 20);
    const uint32_t link = rd32(f, sh + 24);
    const uint32_t entsize = rd32(f, sh + 36) ? rd32(f, sh + 36) : 16;
    const size_t strsh = shoff + static_cast<size_t>(link) * shentsize;
    if (strsh + 40 > f.size()) break;
    const uint32_t str_off = rd32(f, strsh + 16);
    for (uint32_t s = 0; s + entsize <= sym_size; s += entsize) {
      const uint32_t name = rd32(f, sym_off + s);
      const uint32_t value = rd32(f, sym_off + s + 4);
      if (name == 0 || str_off + name >= f.size()) continue;
      const char* cname = reinterpret_cast<const char*>(&f[str_off + name]);
      g_image.symbols[std::string(cname, strnlen(cname, f.size() - str_off - name))] = value;
    }
  }
  return 0;
}

extern "C" int od_tb_elf_word(uint32_t addr, uint32_t* data) {
  int found = 0;
  uint32_t word = 0;
  for (uint32_t b = 0; b < 4; ++b) {
    auto it = g_image.bytes.find(addr + b);
    if (it != g_image.bytes.end()) {
      found = 1;
      word |= static_cast<uint32_t>(it->second) << (8 * b);
    }
  }
  *data = word;
  return found;
}

extern "C" unsigned int od_tb_elf_symbol(const char* name) {
  auto it = g_image.symbols.find(name);
  return it == g_image.symbols.end() ? 0u : it->second;
}

extern "C" unsigned int od_tb_elf_entry() { return g_image.entry; }
