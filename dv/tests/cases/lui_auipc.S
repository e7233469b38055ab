/* LUI and AUIPC: upper immediates, the sign of bit 31, and AUIPC relative to its own pc. */
#include "od_test.h"

TEST_BEGIN
  lui a1, 0xfffff
  check a1, 0xfffff000, 1
  lui a1, 0x80000
  check a1, 0x80000000, 2
  lui a1, 0
  check a1, 0, 3
  lui a1, 0x12345
  addi a1, a1, 0x678
  check a1, 0x12345678, 4
  lui a1, 0x12345
  addi a1, a1, -1
  check a1, 0x12344fff, 5
  .option push
  .option norvc
here:
  auipc a2, 0
  la a3, here
  check_eq a2, a3, 6
there:
  auipc a2, 1                /* pc + 0x1000 */
  la a3, there + 0x1000
  check_eq a2, a3, 7
elsewhere:
  auipc a2, 0xfffff          /* pc - 0x1000 */
  la a3, elsewhere - 0x1000
  check_eq a2, a3, 8
  .option pop
  pass
