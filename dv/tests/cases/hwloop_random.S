/* Hardware loops with bodies and counts chosen at random once (fixed program): single and
 * nested loops, bodies of ALU, MUL, load and store instructions with forward branches that
 * go either way, 16- and 32-bit encodings, bodies starting at any halfword, and nested loops
 * whose last instructions coincide. Every retired instruction is compared with the reference
 * model; the program passes when it ends. */
#include "od_hwloop_asm.h"

  .data
  .balign 4
rbuf:
  .space 64

  .text
TEST_BEGIN
  la s1, rbuf
  /* case 0 */
  .option push
  .option rvc
  li s2, 739
  li s3, 180
  li s4, -452
  li s5, -429
  li s6, -931
  li s7, 611
  li t3, -411
  li t4, 868
  li t5, -86
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 3
  lp_setup 0, 10, .Ls0
  lw t3, 0(s1)
  blt s6, s4, .Lsk1
  mul s6, t4, s7
.Lsk1:
  sw s2, 48(s1)
  srli s7, s5, 0
.Ls0:
  srli s4, t5, 4
  .option pop
  /* case 1 */
  .option push
  .option rvc
  li s2, -709
  li s3, 826
  li s4, -92
  li s5, 481
  li s6, 433
  li s7, 191
  li t3, -963
  li t4, 457
  li t5, -426
  .balign 8
  li a0, 3
  lp_setup 0, 10, .Ls1
  lw s3, 16(s1)
  add t4, s7, s6
  srli s5, t4, 4
  sw t4, 28(s1)
.Ls1:
  sw s2, 8(s1)
  .option pop
  /* case 2 */
  .option push
  .option rvc
  li s2, -986
  li s3, 231
  li s4, -905
  li s5, 916
  li s6, -377
  li s7, 656
  li t3, -791
  li t4, -844
  li t5, -31
  .balign 8
  c.nop
  li a0, 7
  lp_setup 0, 10, .Ls2
  addi s7, t3, -43
  mul t3, s3, s2
  sub t3, s7, t4
  sub t3, t3, s5
  sub s5, s3, s3
.Ls2:
  srli s6, t4, 3
  .option pop
  /* case 3 */
  .option push
  .option rvc
  li s2, -369
  li s3, -688
  li s4, -890
  li s5, -967
  li s6, 648
  li s7, -808
  li t3, -54
  li t4, -864
  li t5, 348
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 8
  lp_setup 0, 10, .Ls3
  slli s3, t5, 1
  sw t3, 48(s1)
  xor s2, s4, s6
.Ls3:
  srli s3, t5, 4
  .option pop
  /* case 4 */
  .option push
  .option norvc
  li s2, -918
  li s3, 925
  li s4, -97
  li s5, 832
  li s6, -403
  li s7, 134
  li t3, 842
  li t4, 210
  li t5, -858
  .balign 8
  nop
  nop
  nop
  li a0, 9
  lp_setup 0, 10, .Ls4
  lw s4, 56(s1)
  xor s7, s6, s6
  add s7, t4, s7
  mul s4, s5, s7
  lw s2, 36(s1)
.Ls4:
  mul s2, t3, s2
  .option pop
  /* case 5 */
  .option push
  .option rvc
  li s2, 507
  li s3, -396
  li s4, 632
  li s5, 941
  li s6, 627
  li s7, 282
  li t3, 739
  li t4, -997
  li t5, 189
  .balign 8
  li a0, 11
  lp_setup 0, 10, .Ls5
  srli s4, s5, 3
  slli s4, t3, 1
  blt s3, t4, .Lsk2
  mul s4, s7, s4
.Lsk2:
  bne s6, t4, .Lsk3
  lw s6, 24(s1)
.Lsk3:
  lw t5, 44(s1)
.Ls5:
  srli t3, s2, 3
  .option pop
  /* case 6 */
  .option push
  .option rvc
  li s2, 162
  li s3, 426
  li s4, -536
  li s5, 731
  li s6, 784
  li s7, 648
  li t3, -49
  li t4, 885
  li t5, 747
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 3
  lp_setup 0, 10, .Ls6
  bne s5, s2, .Lsk4
  sub t3, t5, s4
.Lsk4:
  addi s6, t4, 63
  xor t5, s7, s6
  beq t4, s2, .Lsk5
  xor s6, s4, t5
.Lsk5:
  lw s2, 52(s1)
  sw t5, 0(s1)
.Ls6:
  mul t3, s5, s4
  .option pop
  /* case 7 */
  .option push
  .option rvc
  li s2, -200
  li s3, 734
  li s4, -433
  li s5, 540
  li s6, 343
  li s7, -309
  li t3, 727
  li t4, 339
  li t5, -82
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 4
  lp_setup 1, 10, .Lo7
  addi t5, s2, -47
  add t5, s7, s6
  li a1, 5
  lp_setup 0, 11, .Li7
  slli t3, s7, 4
  addi s5, t5, 43
  addi s6, s3, 48
  mul s2, s2, t4
  lw s4, 0(s1)
.Li7:
  addi s7, t3, -45
.Lo7:
  srli s4, s3, 2
  .option pop
  /* case 8 */
  .option push
  .option norvc
  li s2, -137
  li s3, -141
  li s4, 951
  li s5, -286
  li s6, -129
  li s7, 522
  li t3, 447
  li t4, 116
  li t5, 742
  .balign 8
  li a0, 2
  lp_setup 0, 10, .Ls8
  beq s6, s4, .Lsk6
  srli s4, s4, 3
.Lsk6:
.Ls8:
  sub t4, s2, t5
  .option pop
  /* case 9 */
  .option push
  .option rvc
  li s2, 474
  li s3, 668
  li s4, -489
  li s5, 606
  li s6, 262
  li s7, -528
  li t3, 224
  li t4, -106
  li t5, 314
  .balign 8
  c.nop
  c.nop
  li a0, 4
  lp_setup 1, 10, .Lo9
  li a1, 5
  lp_setup 0, 11, .Li9
  bne s2, t4, .Lsk7
  sub s4, t3, s2
.Lsk7:
  mul s2, t5, s6
  bgeu s3, t4, .Lsk8
  sub s5, s5, s2
.Lsk8:
.Li9:
  lw t3, 4(s1)
  add t3, t3, s4
.Lo9:
  mul s3, t5, s2
  .option pop
  /* case 10 */
  .option push
  .option rvc
  li s2, -276
  li s3, -505
  li s4, 131
  li s5, -757
  li s6, 709
  li s7, -823
  li t3, -399
  li t4, -840
  li t5, -154
  .balign 8
  c.nop
  c.nop
  li a0, 2
  lp_setup 1, 10, .Lo10
  li a1, 5
  lp_setup 0, 11, .Li10
  beq s6, t3, .Lsk9
  add s6, t3, t5
.Lsk9:
  sw t5, 44(s1)
.Li10:
  srli t3, t5, 1
  sub s4, s4, s7
.Lo10:
  lw t3, 20(s1)
  .option pop
  /* case 11 */
  .option push
  .option norvc
  li s2, -965
  li s3, -210
  li s4, 164
  li s5, 721
  li s6, -125
  li s7, 158
  li t3, 488
  li t4, 371
  li t5, 917
  .balign 8
  nop
  nop
  li a0, 3
  lp_setup 0, 10, .Ls11
  beq t5, s3, .Lsk10
  addi t4, s5, 52
.Lsk10:
  sw t5, 44(s1)
  sub t5, t4, s6
  xor s5, s3, t5
  addi s7, t5, 60
  srli s4, s2, 4
  sub s7, s4, s3
.Ls11:
  mul t5, t5, s3
  .option pop
  /* case 12 */
  .option push
  .option norvc
  li s2, 550
  li s3, 634
  li s4, -972
  li s5, -55
  li s6, -290
  li s7, -707
  li t3, -897
  li t4, 84
  li t5, 670
  .balign 8
  nop
  li a0, 4
  lp_setup 1, 10, .Lo12
  li a1, 1
  lp_setup 0, 11, .Li12
  mul s3, s6, t3
  slli t4, t4, 3
  sub s5, s6, s7
  beq s6, s3, .Lsk11
  slli s7, s5, 3
.Lsk11:
.Li12:
  addi t3, t3, 62
  sub t4, s4, s7
.Lo12:
  srli t3, s7, 4
  .option pop
  /* case 13 */
  .option push
  .option rvc
  li s2, -260
  li s3, 960
  li s4, -672
  li s5, 941
  li s6, 955
  li s7, -22
  li t3, -543
  li t4, 740
  li t5, 410
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 1
  lp_setup 1, 10, .Lo13
  li a1, 3
  lp_setup 0, 11, .Li13
  mul s7, t4, s2
  bne s7, s4, .Lsk12
  add s2, s7, t5
.Lsk12:
  sub t4, s5, t4
  bgeu t5, s6, .Lsk13
  srli t5, t4, 2
.Lsk13:
  xor t5, s3, t4
.Li13:
.Lo13:
  srli s4, s3, 2
  .option pop
  /* case 14 */
  .option push
  .option rvc
  li s2, -134
  li s3, 695
  li s4, 764
  li s5, -774
  li s6, -400
  li s7, -91
  li t3, -382
  li t4, -690
  li t5, 202
  .balign 8
  c.nop
  li a0, 7
  lp_setup 0, 10, .Ls14
.Ls14:
  lw s3, 40(s1)
  .option pop
  /* case 15 */
  .option push
  .option rvc
  li s2, 619
  li s3, 484
  li s4, 703
  li s5, -873
  li s6, 365
  li s7, -117
  li t3, -134
  li t4, -710
  li t5, 38
  .balign 8
  li a0, 1
  lp_setup 0, 10, .Ls15
  srli s5, t3, 3
.Ls15:
  lw s7, 4(s1)
  .option pop
  /* case 16 */
  .option push
  .option norvc
  li s2, 720
  li s3, 602
  li s4, -765
  li s5, -884
  li s6, -991
  li s7, -723
  li t3, -363
  li t4, 659
  li t5, 509
  .balign 8
  nop
  nop
  nop
  li a0, 4
  lp_setup 1, 10, .Lo16
  li a1, 1
  lp_setup 0, 11, .Li16
  srli t5, s2, 3
.Li16:
  lw t4, 20(s1)
  lw t3, 56(s1)
.Lo16:
  sub t3, s4, s3
  .option pop
  /* case 17 */
  .option push
  .option rvc
  li s2, 455
  li s3, -788
  li s4, 242
  li s5, -953
  li s6, -371
  li s7, 753
  li t3, 334
  li t4, 830
  li t5, -182
  .balign 8
  li a0, 10
  lp_setup 0, 10, .Ls17
  slli t3, t3, 2
  addi s2, s7, 4
.Ls17:
  xor s3, s7, t5
  .option pop
  /* case 18 */
  .option push
  .option norvc
  li s2, 719
  li s3, 690
  li s4, 559
  li s5, -125
  li s6, -345
  li s7, 602
  li t3, -92
  li t4, -959
  li t5, 475
  .balign 8
  nop
  nop
  nop
  li a0, 8
  lp_setup 0, 10, .Ls18
  slli s3, t4, 3
.Ls18:
  sub s2, s5, s3
  .option pop
  /* case 19 */
  .option push
  .option norvc
  li s2, -104
  li s3, 742
  li s4, -45
  li s5, 342
  li s6, -487
  li s7, 973
  li t3, -291
  li t4, 122
  li t5, 292
  .balign 8
  nop
  li a0, 2
  lp_setup 1, 10, .Lo19
  lw t5, 16(s1)
  mul t3, s4, s2
  li a1, 4
  lp_setup 0, 11, .Li19
  xor s2, s6, t5
  blt s7, t4, .Lsk14
  srli s7, s5, 0
.Lsk14:
  sub t4, s6, s4
  bgeu s6, s5, .Lsk15
  lw s6, 8(s1)
.Lsk15:
.Li19:
  addi t4, s2, 44
.Lo19:
  xor s3, t4, s6
  .option pop
  /* case 20 */
  .option push
  .option norvc
  li s2, -418
  li s3, -529
  li s4, 718
  li s5, 258
  li s6, 651
  li s7, -906
  li t3, -906
  li t4, -367
  li t5, 981
  .balign 8
  nop
  nop
  nop
  li a0, 7
  lp_setup 0, 10, .Ls20
  addi t5, s2, 36
  mul s7, s7, t3
  sub s6, t4, s2
.Ls20:
  slli s7, t5, 3
  .option pop
  /* case 21 */
  .option push
  .option rvc
  li s2, -909
  li s3, 212
  li s4, -420
  li s5, -791
  li s6, -577
  li s7, -213
  li t3, -466
  li t4, 603
  li t5, 85
  .balign 8
  c.nop
  c.nop
  c.nop
  li a0, 11
  lp_setup 0, 10, .Ls21
  mul s7, s2, t3
  bne s5, s3, .Lsk16
  sw s7, 20(s1)
.Lsk16:
  slli t3, s4, 1
  srli s7, t3, 4
  addi t5, s7, -40
  srli s2, t4, 2
.Ls21:
  mul t5, t3, s3
  .option pop
  /* case 22 */
  .option push
  .option norvc
  li s2, -789
  li s3, 191
  li s4, -541
  li s5, 70
  li s6, 531
  li s7, 29
  li t3, 307
  li t4, 957
  li t5, 419
  .balign 8
  nop
  nop
  nop
  li a0, 10
  lp_setup 0, 10, .Ls22
.Ls22:
  lw s3, 20(s1)
  .option pop
  /* case 23 */
  .option push
  .option rvc
  li s2, 154
  li s3, -8
  li s4, -556
  li s5, 502
  li s6, -48
  li s7, -278
  li t3, 799
  li t4, 13
  li t5, 476
  .balign 8
  c.nop
  c.nop
  li a0, 11
  lp_setup 0, 10, .Ls23
  addi s5, s4, -16
  mul t4, s3, s3
  bne t3, s7, .Lsk17
  sub s7, t5, s7
.Lsk17:
  lw s6, 16(s1)
.Ls23:
  xor s3, t5, s7
  .option pop
  pass
