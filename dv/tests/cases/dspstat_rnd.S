/* DSPSTAT.RND is stored (registers chapter, "CSRs: DSP extension": DSPSTAT [0] SV, [2:1] RND
 * RW, "11 reads back as written"; no instruction of this release reads RND). A CSRRW of 7
 * reads back 7 (code 1); then every value of RND with SV 0 and 1, written by CSRRW and read
 * back (codes 2 to 9); RND set and cleared by CSRRSI and CSRRCI beside SV (codes 10 to 13); RND
 * kept when a saturating instruction sets SV (code 14: ADDS.H of 0x7FFF + 1 saturates in lane
 * 0, its result code 15). The reference model checks every read too. */
#include "od_test.h"
#include "od_dsp_asm.h"

/* DSPSTAT := val (CSRRW), then it must read val. Uses t0. */
.macro rnd_row val, code
  li t0, \val
  csrw OD_CSR_DSPSTAT, t0
  csrr t0, OD_CSR_DSPSTAT
  check t0, \val, \code
.endm

TEST_BEGIN
  .option push
  .option norvc
  rnd_row 7, 1
  rnd_row 0, 2
  rnd_row 1, 3
  rnd_row 2, 4
  rnd_row 3, 5
  rnd_row 4, 6
  rnd_row 5, 7
  rnd_row 6, 8
  rnd_row 7, 9
  csrwi OD_CSR_DSPSTAT, 0
  csrsi OD_CSR_DSPSTAT, 4
  csrr t0, OD_CSR_DSPSTAT
  check t0, 4, 10
  csrsi OD_CSR_DSPSTAT, 3
  csrr t0, OD_CSR_DSPSTAT
  check t0, 7, 11
  csrci OD_CSR_DSPSTAT, 4
  csrr t0, OD_CSR_DSPSTAT
  check t0, 3, 12
  csrci OD_CSR_DSPSTAT, 1
  csrr t0, OD_CSR_DSPSTAT
  check t0, 2, 13
  /* RND = 10, SV = 0; a saturating add sets SV and leaves RND */
  csrwi OD_CSR_DSPSTAT, 4
  li a1, 0x00007fff
  li a2, 0x00000001
  od_simd 0, 2, 13, 11, 12   /* ADDS.H a3 = a1 + a2 */
  check a3, 0x00007fff, 15
  csrr t0, OD_CSR_DSPSTAT
  check t0, 5, 14
  .option pop
  pass
