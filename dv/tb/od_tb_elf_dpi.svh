// DPI-C imports of the testbench ELF loader (od_tb_elf.cc).
import "DPI-C" function int od_tb_elf_load(input string path);
import "DPI-C" function int od_tb_elf_word(
  input int unsigned addr,
  output int unsigned data
);
import "DPI-C" function int unsigned od_tb_elf_symbol(input string name);
import "DPI-C" function int unsigned od_tb_elf_entry();
import "DPI-C" function int unsigned od_tb_elf_unplaced(
  input int unsigned base0,
  input int unsigned bytes0,
  input int unsigned base1,
  input int unsigned bytes1,
  input int unsigned base2,
  input int unsigned bytes2,
  input int unsigned base3,
  input int unsigned bytes3,
  output int unsigned count
);
