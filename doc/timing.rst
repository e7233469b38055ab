======
Timing
======

Every figure in this chapter is a specification. Where a test asserts a figure in cycles,
the "Measured" entry names it and its make target; "not yet measured" means that the test does
not exist yet (the planned test is named). The timing tests measure a block of N and of 2N
copies between two reads of ``mcycle`` and compare the difference with the figure. Results are
recorded in the README, not here; this chapter was written without running them.

Definitions
===========

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Definition
   * - issue cycle
     - the cycle an instruction moves from D into E1
   * - distance *d*
     - consumer issue cycle minus producer issue cycle (*d* >= 1; the two are never in one
       pair)
   * - latency *L*
     - a consumer at distance *d* stalls max(0, *L* - *d*) cycles
   * - occupancy
     - cycles an instruction holds E1 (1 unless stated)
   * - penalty
     - cycles in which D issues nothing because of a control transfer (bubbles seen by issue)

Instruction classes
===================

.. list-table::
   :header-rows: 1
   :widths: 30 9 9 12 40

   * - Class
     - Slot
     - *L*
     - Occupancy
     - Notes
   * - ALU: OP, OP-IMM, LUI, AUIPC
     - 0, 1
     - 1
     - 1
     - result forwarded from the E2 register
   * - JAL, JALR (link value in rd)
     - 0
     - 1
     - 1
     - penalties below
   * - conditional branch
     - 0
     - 
     - 1
     - resolves in E1; penalties below
   * - load: LB LH LW LBU LHU, FLW, PLW, PLH, PLXY
     - 0
     - 2
     - 1
     - data forwarded from the W register; PLXY writes two GPRs, both *L* = 2. TCM loads
       only: a load outside the DTCMs waits at W (section "Accesses outside the DTCMs").
       A misaligned LH, LHU, LW, FLW, PLW, PLH or PLXY half whose bytes all lie in one DTCM
       (for a PLXY half, its own DTCM) takes the same cycles as an aligned load, also when it
       runs into the next 8-byte row: no extra cycle, no replay of its own, *L* = 2 (the two
       rows are read in the same cycle, on the DTCM's two read ports, from its two banks);
       every other misaligned access traps (programmer's model, trap causes)
   * - store: SB SH SW, FSW, PSW, PSH
     - 0
     - 
     - 1
     - store data and address are E1 operands (a load feeding the data at *d* = 1 stalls 1);
       0 stall unless the store buffer is full
   * - pointer update (post/pre-modify), PSET MSET BSET LSET PMODE
     - 0
     - 1
     - 1
     - the next pointer access sees the new value with no stall
   * - PGET
     - 0
     - 1
     - 1
     - 
   * - MUL MULH MULHSU MULHU
     - 1
     - 2
     - 1
     - 
   * - DIV DIVU REM REMU
     - 1
     - 18
     - 18
     - 1 set-up + 16 radix-4 iterations + 1 result; pairs only as the older instruction (a
       younger partner waits with it in E1); the next issue is 18 cycles later. Squashed by
       a flush or an interrupt, the divide leaves its operation in the divider, which
       completes it; its replay with the same operation and operands takes max(2, the
       cycles the divider still needs + 1); any other divide that finds a squashed
       operation in the divider takes 19 (one compare cycle, then a new start). Section
       "Divide cancel and replay" below
   * - SIMD (custom-1)
     - 1
     - 1
     - 1
     - flags *L* = 1
   * - compare and flag operation (custom-2) to predicate
     - 0, 1
     - 1
     - 1
     - 
   * - MAC (custom-0 arithmetic) to MAC on the same accumulator
     - 1
     - 1
     - 1
     - accumulator forwarded in E2 from the W register; one MAC per cycle
   * - MAC to ACC.EXT, ACC.ADD, ACC.SRA/SLL reading that accumulator
     - 1
     - 1
     - 1
     - accumulator read in E2 with forwarding
   * - ACC.CLR, ACC.WLO, ACC.WHI to accumulator consumer
     - 1
     - 1
     - 1
     - 
   * - ACC.EXT to GPR consumer
     - 1
     - 2
     - 1
     - like a load
   * - ACC.EXT.P, MULHR.WQ, MULHRC.WQ to GPR consumer
     - 1
     - 2
     - 1
     - like ACC.EXT; MULHR: four partial products in E1, one carry-save sum and adder in E2
   * - Q31 x Q15 and Q31 x Q31 multiply-accumulate, DOT2.HBL/HBH, DOT4.BUU, SADA.BU, ACC.RND
       to MAC on the same accumulator
     - 1
     - 1
     - 1
     - as MAC; one issue cycle each (Q31 x Q31 on four arrays in E1)
   * - exact-rule forms (xop 3) and rounded Q31 x Q31 (xop 2) to MAC on the same accumulator
     - 1
     - 1
     - 1
     - as MAC: Q31 x Q31 on four arrays in E1, one wider carry-save sum and adder in E2
   * - MULH.WQ to GPR consumer (when its encoding is enabled)
     - 1
     - 2
     - 1
     - like MULHR.WQ
   * - complex MAC (xop 1) and dual-lane MAC (xop 4 sub 0..2) to MAC on either accumulator of
       the pair (specified, not built)
     - 1
     - 1
     - 1
     - both accumulators forwarded in E2 from the W register; one complex MAC per cycle;
       flags of both accumulators *L* = 2
   * - ETSI LMAC, LMSU, LMULT (xop 5) to MAC on the same accumulator
     - 1
     - 1
     - 1
     - as MAC: the product clamp in E1 beside the array, one add and clamp in E2
   * - exchanged and difference dual MACs (xop 4 sub 3..5) to MAC on the same accumulator
       (specified, not built)
     - 1
     - 1
     - 1
     - as MAC
   * - CMULR.HQ, CMULRJ.HQ, ACC.NORM, ACC.EXTV to GPR consumer (specified, not built)
     - 1
     - 2
     - 1
     - like ACC.EXT
   * - SIMD second set (CLS, UNPK, NARS, NARSU, SRARI.H, SRARCI.H, ASX, SAX, HADD, HSUB,
       ABSD, ADDUS.B, SUBUS.B, MINU.B, MAXU.B, ABSDU.B, PACKHH/HL/LH)
     - 1
     - 1
     - 1
     - as SIMD; flags *L* = 1
   * - custom-0 Z, N, V of an accumulator to a predicate on that accumulator or FGET
     - 1
     - 2
     - 1
     - flags formed at W from the MAC unit's W register (the accumulator itself reaches the
       next custom-0 instruction at *L* = 1)
   * - Z, N, V of a GPR to a predicate on that GPR or FGET
     - 0, 1
     - 
     - 1
     - the latency of the GPR's value (this table): *L* = 1 from E1 results (ALU, LUI,
       AUIPC, JAL/JALR links, custom-1, PGET), *L* = 2 from loads (LW .. PLXY, both
       destinations), MUL, ACC.EXT, ACC.EXT.P, MULHR.WQ; *L* = 3 from CSR reads and FP
       instructions with an integer destination. Z and N are formed in E1 from the forwarded
       value of the E2 or W producer, V travels with it
   * - custom-2 (compare, flag logic, FGET, CMPL) to a predicate on the static flag or to
       SEL.B
     - 0, 1
     - 1
     - 1
     - the lane mask of CMPL is forwarded from E2 and W like a static flag; SEL.B is custom-1
       (*L* = 1)
   * - FADD FSUB FMUL FMADD FMSUB FNMADD FNMSUB
     - 1
     - 3
     - 1
     - pipelined: E1 (carry-save multiply, alignment), E2 (add, leading-zero anticipation),
       normalization and rounding in W; one per cycle; the result is written at W and read
       in D through the register-file write-through (no forwarding into E1)
   * - FSGNJ* FMIN FMAX FMV.X.W FMV.W.X FEQ FLT FLE FCLASS
     - 1
     - 3
     - 1
     - computed in E1, delivered at W like the other FPU results
   * - FCVT.W[U].S FCVT.S.W[U]
     - 1
     - 3
     - 1
     - integer destination (FCVT.W[U].S, FEQ FLT FLE FCLASS FMV.X.W) has the same *L* = 3
   * - FDIV.S FSQRT.S
     - 1
     - 30
     - 28
     - E1 in cycles t..t+27 (1 set-up + 26 iterations + 1 hand-over), result at W in t+29; a
       dependent issues 2 cycles after the divide leaves E1. Pairs in either order; the
       partner in slot 0 waits in E1 with it (in-order retirement). A younger one paired
       with a mispredicting older instruction is cancelled in its first E1 cycle. Squashed
       by a flush at W or an interrupt, it leaves its operation in the unit, as a DIV does:
       its replay with the same operation and operands takes max(2, the cycles the unit
       still needs + 1), another FDIV.S or FSQRT.S that finds a squashed operation there 29
       (section "Divide cancel and replay")
   * - FP instruction with rm = dynamic after a CSR instruction on ``frm`` or ``fcsr``
     - 1
     - 4
     - 
     - waits in D until the CSR instruction has left W (``frm`` is read in E1 in program
       order); a reserved ``frm`` makes it an illegal instruction
   * - CSR read (no write)
     - 0
     - 3
     - 1
     - issues alone; read at W (exact in program order)
   * - CSR write (CSRRW, or CSRRS/CSRRC with a non-zero source)
     - 0
     - 
     - 1
     - issues alone; written at W. A write to a CSR that younger instructions use before W
       (``LPSTARTk``, ``LPENDk``, ``LPCOUNTk``, ``LBCTL``, ``mstatus``, ``pmpcfg``,
       ``pmpaddr``) flushes them and refetches: the next instruction is in D 3 cycles after
       the CSR instruction is in W. ``DSPFLAGS``, ``DSPXV`` and ``DSPSTAT`` need no flush:
       a CSR instruction in E1 or E2 holds every flag reader in D (the flags are read in E1
       after the CSR's W). Other CSR writes cost nothing more
   * - ECALL, EBREAK, MRET
     - 0
     - 
     - 1
     - alone; taken at W; the target is in D 3 cycles after W
   * - FENCE
     - 0
     - 
     - 1
     - alone; issues only when the store buffer is empty and E1 holds no store (with the
       BIU, also when every AXI write has its response)
   * - FENCE.I
     - 0
     - 
     - 1
     - alone; same issue condition as FENCE; refetch from W: next instruction in D 3 cycles
       after W
   * - WFI
     - 0
     - 
     - 
     - alone; retires at W once an external interrupt is pending and enabled (``mip.MEIP``
       or the controller's request, and ``mie.MEIE``, whatever ``mstatus.MIE``) or a debug
       halt is requested; until then it holds W: its first waiting W cycle flushes the
       younger instructions and refetches after it, E1 then stalls, and ``sleeping_o`` is 1
       from the cycle after its first waiting W cycle up to the cycle it retires. Wake-up:
       the WFI retires in the first W cycle in which the condition holds (``mip.MEIP`` is
       registered: the cycle after the controller's request condition; the request itself
       also wakes it). With w0 its first waiting W cycle and r the cycle it retires, the
       next instruction (refetched from w0, waiting in D while E1 stalls, the stall a flop
       released in r + 1) is in W in cycle max(w0 + 6, r + 4); when an interrupt is taken in
       r, the handler's first instruction is in D in r + 3. A source set pending by a store
       just before the WFI: the WFI waits 3 cycles and the next instruction is in W 8 cycles
       after the store. No program of ``make test`` measures it
   * - LP.SETUP
     - 0
     - 
     - 1
     - fixed 3-cycle penalty (redirect from E1 to pc + 4)
   * - LB.LOCK, LB.UNLOCK
     - 0
     - 
     - 1
     - no stall; affects fills from the next fetch on

A predicated-off extension instruction has exactly the timing of the executed one.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Measured
   * - ALU to dependent ALU at *d* = 1: 0 stall
     - ``timing_alu_alu`` (make test)
   * - load to dependent at *d* = 1: 1 stall; at *d* = 2: 0
     - ``timing_load_use`` (make test)
   * - MUL to dependent at *d* = 1: 1 stall
     - ``timing_mul_use`` (make test)
   * - two independent ALU instructions issue in one cycle
     - ``timing_dual_issue`` (make test)
   * - DIV and REM: 18 cycles
     - ``timing_div`` (make test)
   * - replay of a squashed divide (same operands: the held result), another divide after
       a squashed one: 19 cycles
     - not yet measured (planned ``timing_div_replay``, make test); ``irq_div_progress`` and
       ``irq_div_periodic`` check the results (make test)
   * - CSR read latency, CSR write flush, FENCE, FENCE.I
     - not yet measured (planned ``timing_csr_fence``, make test)
   * - MAC to MAC on one accumulator: one per cycle
     - ``timing_mac_b2b`` (make test)
   * - ACC.EXT to GPR consumer at *d* = 1: 1 stall; MAC to ACC.EXT: 0
     - ``timing_accext_use`` (make test)
   * - PLXY with post-modify of both pointers: one per cycle, no extra cycle; MAC2.HQ
       paired with PLXY: one pair per cycle
     - ``timing_plxy`` (make test)
   * - predicated-off extension instruction: same timing as executed (MAC2.HQ with PLXY,
       pointer load to use, ACC.EXT to use)
     - ``timing_pred_off`` (make test)
   * - compare to predicate at *d* = 1: 0 stall; MAC flags to a predicate on the accumulator
       or FGET of it, pointer-load flags to a predicate on the loaded GPR at *d* = 1: 1 stall
     - checked for function, not timed (``dsp_pred``, ``dsp_corner``, make test)
   * - MULHR.WQ to a predicate on V of its destination at *d* = 1: 1 stall; SUBUS.B to a
       predicate on Z of its destination: 0 stall
     - ``timing_q31`` (make test)
   * - exact-rule Q31 x Q31 (MACWW.Q.X, MACWWR.Q.X) to MAC on the same accumulator: one per
       cycle
     - not yet measured (a timing program of the new forms, make test)
   * - FPU: FADD, FMADD, FSGNJX to dependent at *d* = 1: 2 stalls; FCVT.W.S to integer
       consumer: 2 stalls; FMV.W.X to dependent FADD: 4 cycles (one slot); FLW to FP
       consumer: 1 stall; independent FADD: one per cycle; FDIV.S, FSQRT.S: 28 cycles, with
       a paired ADDI: 28, with a dependent FADD: 31; mispredicted branch with a paired FDIV.S:
       same cost as with a paired ADDI; ``fsrm`` to a dynamic-mode FADD: 5 cycles per pair,
       2 with a static mode
     - ``timing_fpu`` (make test)

Control transfers
=================

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Case
     - Penalty
     - Measured
   * - conditional branch, correctly predicted not taken
     - 0
     - not yet measured (planned ``timing_branch``, make test)
   * - predicted-taken branch or jump, BTB hit (direction correct), target a 16-bit
       instruction at any halfword of its fetch line, or a 32-bit instruction in halfword 0, 1
       or 2, or in halfword 3 of an ITCM line (the whole next line, with its own prediction,
       comes with the target's line, fetch page, section "Alignment of a fetch target"; also
       when the target is itself a predicted-taken 32-bit branch or jump) except in the cases
       of the next row
     - at most 1
     - ``timing_taken_branch`` (make test); ``timing_target_align`` (make test): a trained
       chain of predicted jumps, each to the next at halfword 0, 1, 2 or 3, 16-bit and 32-bit
       (32-bit at halfword 3: next row), one issue cycle and at most one bubble per jump; a
       predicted JAL to a 32-bit target at halfword 0, 1, 2 and 3 reaches it in the same
       number of cycles (the target reads ``mcycle``)
   * - predicted-taken branch or jump, BTB hit, target a 32-bit instruction in halfword 3
       (the last) of its fetch line, when the next line's halfword 0 does not come with the
       target's line: a hardware-loop end at halfword 0 of the next line (the target is the
       last instruction of an active loop body), code outside the ITCM (also an instruction
       that straddles out of the ITCM's last line: its upper half is outside the ITCM), the
       next line's ITCM bank refused in that cycle (the AXI slave's forced slot or a
       read-merge-write), or fewer than two free fetch-queue entries in the cycle the
       target's line is in F2 (registered occupancy)
     - at most 2
     - not a timing program of make test: the target's line and the line after it are fetched
       in consecutive cycles, so the instruction is complete one cycle later than a target in
       halfwords 0 to 2. Why each case stays: a loop end there needs the loop step of the
       next line, which F2 makes only for the line it holds (the line then comes from
       halfword 0 with its step); AXI code comes one line per response through the bus
       interface unit; a refused bank gives no word; with fewer than two free entries the
       queue holds at least three entries ahead of the target's line, which issue first
       (after a redirect the queue is empty, so this case never follows one).
       ``timing_target_align`` checks its trained chain of predicted 32-bit jumps at halfword
       3 against this row's bound, although the chain takes the row above
   * - return (JALR predicted by the return stack), correct
     - at most 1
     - ``timing_ras`` (make test): nesting up to the stack depth, every return predicted;
       one level deeper, one 3-cycle mispredict per chain
   * - return after a return stack that a wrong path moved: a mispredicted return (or any
       redirect) whose wrong path popped and pushed entries, then a call and its return on the
       correct path
     - at most 1 (the return is predicted)
     - not yet measured (planned ``fe_ras_repair``, make test): every redirect restores the
       speculative stack, entries and pointers, from the resolved copy (fetch page, "State")
   * - BTB set aliasing: three taken branches in one 2-way set
     - 3 per eviction
     - ``timing_btb_alias`` (make test)
   * - stale BTB entry on an instruction that is not a branch or jump (the entry's last
       halfword is the last halfword of a 16-bit or 32-bit non-branch, for example after code
       was rewritten without FENCE.I)
     - 3 on the first pass, 0 on every later pass
     - not yet measured (planned ``fe_btb_stale``, make test): the predicted-taken mark in F2
       is a mispredict in E1 (3 cycles), and the entry is dropped in the cycle after that F2,
       so the next fetch of the line is not predicted (fetch page, "State")
   * - the first line after FENCE.I (a BTB entry of that line, trained before the FENCE.I)
     - no prediction from the old entry: the target is in D at t + 3 as for any redirect
     - not yet measured (planned ``fe_fence_btb``, make test): the BTB hit is masked in the
       flush cycle of FENCE.I, whose F1 looks up the line after the FENCE.I, and the table is
       empty from the next cycle
   * - mispredict: direction, target, BTB miss on a taken branch or jump, wrong return address
     - 3, fixed
     - ``timing_mispredict`` (BTB miss on a taken branch; make test); ``timing_target_align``
       (make test): taken BEQ and C.BEQZ missing the BTB, each to the next at halfword 0, 1,
       2 and 3 of its line, 3 cycles at every offset. The correct-path instruction is a
       16-bit instruction or a 32-bit instruction at any halfword except in the cases of the
       next row
   * - mispredict, or any redirect (trap entry, MRET, FENCE.I, CSR write refetch, cut
       instruction), to a 32-bit instruction in halfword 3 (the last) of its fetch line when
       the next line's halfword 0 does not come with the target's line (the cases of the
       second predicted-taken row above; the fetch queue is empty after a redirect, so room
       never lacks)
     - 4
     - not a timing program of make test. The target is in D at t + 4, its upper half being
       in the next line, fetched one cycle after the target's line (a refused bank, a loop
       end at halfword 0 of the next line, AXI code)
   * - trap entry (exception), MRET, FENCE.I, CSR write: redirect from W in cycle t
     - target in D at t + 3 (t + 4 in the cases of the row above)
     - not yet measured (planned ``timing_trap``, make test)
   * - LP.SETUP
     - 3, fixed
     - ``timing_hwloop`` (make test)
   * - hardware-loop back edge
     - 0
     - ``timing_hwloop`` (make test)
   * - hardware-loop exit
     - 0
     - ``timing_hwloop`` (make test)

The mispredict penalty is fixed whatever the fetch queue holds and whatever E1 waits for: the
branch is in E1 in cycle t and redirects in its first E1 cycle, even when E1 is stalled (a
divide or FDIV.S older in its pair, a TCM refusal); the redirect is registered at the
front-end boundary at the end of t, F1 addresses the target in t + 1 (and the fetch queue is
emptied at the end of t + 1), the target is in D in t + 3 and in E1 in t + 4 (later only if
E1 is still stalled then). A 32-bit target in the last halfword of an ITCM line is in D in
t + 3 too: F1 reads the next line's 64-bit word from the other ITCM bank (or the loop buffer)
in t + 1, and in t + 2, while F1 looks that line up, the whole next line enters the fetch
queue with the target's line, with the prediction of that lookup (BTB, bimodal table,
return stack), so the target pairs with the instruction after it as at any other offset.
A predicted-taken branch in the next line sends F1 to its target in t + 3, as for any line in
F2. With a hardware-loop end in the next line only its halfword 0 enters in t + 2 and the
rest comes from halfword 1 in t + 3 (the target is still in D in t + 3); with a loop end at
its halfword 0 the target is in D in t + 4 (rows above). F1 fetches the next line again in
t + 2 for the loop buffer's fill, so a loop whose body starts at such a target still spends
one fetch cycle more per iteration than one starting at halfword 0. The figure does not depend
on the fetch queue: the align unit's window reaches every queued line. An instruction whose first
halfword carries a prediction that cuts it (``CUT_PRED``) costs the same 3 cycles: in the
cycle it issues (alone, from D slot 0), D redirects to its own pc with prediction suppressed
instead of passing it to E1; its refetch at the last halfword of a line takes the path
above, so it costs 3 cycles there too. A predicted-taken
branch is seen in F2; F1 is redirected in the next cycle and the sequential fetch of that
cycle is dropped, so at most one fetch cycle is lost; the fetch queue hides it when it holds
enough instructions. A 32-bit branch that straddles two fetch lines is entered in the BTB by
the line of its last halfword and is predicted like any other (its second line is fetched
before the target). A stale BTB mark on the first half of a 32-bit instruction never changes
the instruction: it is presented cut (align-unit page) and the back end redirects to its pc
with prediction suppressed for that line; the cost is that of the back end's redirect.

Data hazards and interlocks
===========================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Hazard
     - Rule
   * - read after write, any register class
     - scoreboard on integer, FP, accumulator and flag registers; stall max(0, *L* - *d*);
       forwarding from E1 results (E2 register), E2 results (W register) and W (register-file
       write-through in D)
   * - load use
     - load to consumer at *d* = 1: 1 stall; *d* >= 2: 0
   * - multiplier
     - MUL to consumer at *d* = 1: 1 stall
   * - define in use (multi-cycle units)
     - DIV, REM, FDIV.S, FSQRT.S hold E1; nothing younger issues until they leave it (the
       partner of their pair waits in E1 with them)
   * - FPU results
     - FP and integer destinations of FPU instructions are busy while the instruction is in
       E1 and E2; the consumer reads the value in D during the producer's W (*L* = 3)
   * - same pair
     - a younger instruction that reads a register written by the older, or writes the same
       register, issues one cycle later (write after read inside a pair is allowed)
   * - write after write
     - ordered by in-order commit; no stall
   * - store buffer full
     - the store waits in D until an entry drains
   * - store buffer drain
     - in order, in cycles where no load in E1 reads that DTCM (a load reads the DTCMs whose
       banks it claims, below: a base + offset or [p + rs2] load reads both); stores to X and
       Y drain independently. A load's read of the next row (second read port) does not
       change this rule
   * - load partially covered by the store buffer
     - no replay and no stall of its own: the cycles of a load the buffer covers fully or not
       at all (row "load" above: *L* = 2, a consumer at *d* = 1 stalls 1 cycle, *d* >= 2
       stalls 0), whatever the number of entries covering it, their order, whether they
       are committed, and the number of older entries still to drain. Each byte of each
       word the load touches is taken from the youngest older store-buffer entry that writes
       it, else from the DTCM read of E1 (the buffer holds every older store to that word that
       has not drained; every drained one has been written to the DTCM before the read);
       the per-byte choice is registered at the end of E1 and the merge is a 2:1 select per
       byte in E2 before the alignment shift. A misaligned load that runs past its word (inside
       its row or into the next row; each PLXY half on its own) takes this rule for each of its
       two words. Drains and the AXI slave cost a load only the refused cycles of the rows
       "DTCM bank given to the AXI slave" and "sub-word store drain" below, which apply to
       every load alike, covered or not. A word is partly covered only through a byte or
       halfword store, whose drain is a read-merge-write: a pair SB, LW of the word the SB
       writes takes the cycles of a pair SB, LW of another word of the same bank
   * - DTCM bank given to the AXI slave (starvation slot)
     - announced one cycle ahead by a flop of the TCM: in that cycle E1 stalls 1 cycle if it
       holds a load whose claimed banks (below) include a refused one; a store-buffer drain
       to that bank waits. An ITCM slot costs the fetch 1 cycle (details below)
   * - E1 stall
     - E1 stalls only on registered state: a divide or FDIV.S/FSQRT.S in E1 that has not
       finished, a registered DTCM refusal, or an external access in E2 or W that will wait
       at W (section "Accesses outside the DTCMs"). D issues nothing while E1 stalls
   * - sub-word store drain (byte or halfword, or any store that covers a 32-bit lane only
       in part)
     - a read-merge-write: the bank is read in the drain cycle and written in the next, a
       refused cycle on that bank (``core_refuse_o``): a load in E1 whose claimed banks
       include it stalls 1 cycle, a fetch to an ITCM bank in it waits 1 cycle. A 32-bit or
       64-bit store writes in its drain cycle
   * - CSR side effects
     - CSR reads and writes are performed at W; writes to the CSRs listed above flush and
       refetch

Accesses outside the DTCMs
==========================

A load or store whose address lies outside the X and Y DTCMs (the core-local peripheral
region, the ITCM or the AXI master port) is an *external access*. E1 forms its address; the
region and the memory attribute (programmer's model, memory attributes) are registered with
the instruction into E2, so every decision below is taken from flops. Cycles count from the
access's E1 cycle *t*: E2 is *t* + 1, the first W cycle *t* + 2.

Issue. No external access is speculative. A load's request leaves in its E2 cycle when
nothing older can still flush it, which E2 knows from flops: no W instruction has an
exception, replays, is a CSR, system or loop-unit instruction, has a watchpoint hit or is a
store outside the DTCMs; the older instruction of its own pair has no exception; no
interrupt entry can be taken (the controller presents a request, ``mie.MEIE`` = 1,
``mstatus.MIE`` = 1 or the core in U mode, the debug unit does not mask interrupts, and no
handler's trap state is saved: the trap unit's entry condition without its W boundary, all
from flops) and no debug halt is requested. PMP is checked on the registered E2 address
before the request leaves: a denied access never leaves and takes its precise access fault
at W. Otherwise the request leaves from the W registers, in the first W cycle in which the
same conditions hold (at W the access is the oldest instruction once the older instruction
of its pair has retired). In every W cycle in which an interrupt entry can be taken, the
entry is taken before the load, which has not left (the entry does not wait for it); in
every W cycle with a debug halt request, the halt's flush (or an entry of that cycle) takes
the load out of W. So a request never leaves in the cycle of an entry or halt taken before
its load.

Wait. An external load waits at W until its data is in the W register: the W register loads
the data in the cycle the port presents it (from the port's response flop), and the load
retires in the next cycle, so its consumers take it by forwarding from the W register as
from a DTCM load. E1 stalls from the load's E2 cycle until the cycle before it retires (a
flop of E2, then the W flops, tell E1), so nothing younger than its pair enters E2 behind
it, and D issues nothing meanwhile: a consumer that waited in D for the load (the load-use
interlock) enters E1 in the cycle the load retires and is in E1 one cycle later. The younger
instruction of its own pair waits in W with it and retires with it (or is discarded with it
when it faults). There is no flush and no refetch, with one exception: a younger instruction
of the pair that belongs to the MAC unit or the FPU cannot wait in W (those units' W stages
advance every cycle), so it does not retire with the access and fetch restarts at it in the
cycle the access retires (after the access's commit); it is in D 3 cycles later, as after a
mispredict.

Stores. An external store retires at W in its first W cycle: a peripheral store writes its
register in that cycle; a store through the AXI master port or to the ITCM enters the write
queue (``Cfg.wq_entries`` entries). The queue's room is known in the store's E2 cycle from
its count and the store in W; when it has none, E1 stalls from *t* + 1 and the store waits
at W until an entry leaves. The queue drains in program order: an AXI store to the bus
interface unit when it grants a write (AW and W from the next cycle), an ITCM store to the
ITCM's core port in a cycle in which its bank is not refused (fetch loses the port in that
cycle; a byte or halfword store is a read-merge-write whose write cycle takes the bank in the
next cycle). A store's error response raises the imprecise bus-error interrupt (source 64,
``IC_BERR``), one per failing store.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - External access (E1 in cycle *t*)
     - Cycles
   * - load from the peripheral region
     - request in *t* + 1, data into the W register in *t* + 2, retires in *t* + 3; the next
       instruction leaves E1 in *t* + 3, a consumer of the load is in E1 in *t* + 4 (after a
       DTCM load: the next instruction in *t* + 1, a consumer in *t* + 2); back-to-back
       peripheral loads: 3 cycles each; a load followed by its consumer: 5 cycles
   * - load from the ITCM (LB, LH, LW, their unsigned forms, FLW, PLW, PLH)
     - request in *t* + 1 on the ITCM's core port, which fetch does not get in that cycle,
       when its bank is not refused (the TCM's refusal flop) and the write queue holds no
       ITCM store; then as a peripheral load: retires in *t* + 3, back-to-back ITCM loads 3
       cycles each. Each cycle the request waits adds one cycle
   * - load through the AXI master port
     - request in *t* + 1 to the bus interface unit, granted in cycle *g* >= *t* + 1 (a read
       credit free, the ordering rules below, the AR register free, fetch and data reads
       alternating on a conflict); on AR from *g* + 1; with the R handshake in cycle *r*, the
       data is in the W register in *r* + 1 and the load retires in *r* + 2, where the next
       instruction leaves E1; a consumer is in E1 in *r* + 3. With the grant in *t* + 1, AR
       accepted at once
       and a slave latency of *L* cycles from the AR to the R handshake: retires in
       *t* + 4 + *L*. An error response is a precise load access fault (``mcause`` 5,
       ``mtval`` the address) in *r* + 2
   * - data-read timeout
     - an AXI load whose R beat has not come ``BUSTO`` cycles after its grant (``BUSTO``
       reset value ``Cfg.bus_timeout``, 1024) ends with a precise load access fault
       (``mcause`` 5, ``mtval`` the address) in *g* + ``BUSTO`` + 2; the bus interface unit
       drops its R beat when it comes, and later accesses proceed normally
   * - store to the peripheral region
     - written in *t* + 2 as it retires (the register acts in *t* + 3); no stall
   * - store through the AXI master port or to the ITCM
     - enters the write queue as it retires in *t* + 2; no stall while the queue has room.
       With the queue full: E1 stalls from *t* + 1 and the store retires in the cycle after
       an entry leaves
   * - load after a store outside the DTCMs
     - the request waits while an older external store is in W (it retires there, so one
       cycle); a peripheral load's request leaves at the earliest two cycles after a
       peripheral store's W cycle (the store is performed in the cycle after its W cycle,
       and the interrupt controller's effective priorities follow a pending change one cycle
       later still); an ITCM load waits while the write queue holds an ITCM store; an AXI
       load waits while the write queue holds an AXI store (the queue drains in order, one
       store per write grant), and the bus interface unit then does not grant it while an
       earlier AXI store to its 8-byte granule waits for its B response, nor an AXI load from
       device memory while any earlier AXI store to device memory does
   * - mispredict of an older branch while an external access is younger
     - 3 cycles, as every mispredict: the access is squashed in D or E1, before its request
   * - interrupt entry or debug halt with an external access in E2 or W
     - taken before an access whose request has not left (``mepc`` or the halted pc is the
       access's pc), in the first cycle in which the entry or halt can be taken: the request
       is held back in that cycle, so it is never granted in it, and the access is performed
       once after the return. An issued load from memory (the ITCM, AXI memory) is
       abandoned: the entry or halt is taken as if it had not left, its data is dropped when
       it comes (never given to a later load), and it runs again after the return. An
       issued load from device memory (the peripheral region, AXI device memory) is
       performed once and waited for: the entry is taken in the cycle it retires, at most 1
       cycle later for a peripheral load (inside the entry bound) and, for an AXI device
       load, after its bus latency, at most ``BUSTO`` + 2 cycles after its grant

At most one external load is in flight; an abandoned AXI load whose data is still to come
does not hold its read credit from the next load, whose data the bus interface unit tells
apart by its order (one ID, responses in order). ``make bench`` measures a polling loop on a
peripheral register and an engine command sequence through the AXI master port.

Hardware loops
==============

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Event
     - Cycles
     - Measured
   * - LP.SETUP to first body instruction
     - 3
     - ``timing_hwloop`` (make test): Loop(n) - Plain(n) = 3 for n = 1 and n = 16
   * - back edge, every iteration including the first
     - 0
     - ``timing_hwloop`` (make test): Loop(32) - Loop(16) = 16 for a one-line body that
       issues in one cycle
   * - exit (fall-through after the last iteration)
     - 0
     - ``timing_hwloop`` (make test), included in Loop(n) - Plain(n) = 3
   * - nested loops sharing an end, inner exit and outer back edge in one commit
     - 0
     - ``timing_hwloop`` (make test): one outer iteration of 8 inner ones costs 13 cycles (MV
       and the inner LP.SETUP 2, set-up 3, inner iterations 8, shared-end back edge 0)
   * - loop buffer miss
     - 0
     - ``lb_itcm_reads`` (make test): the same loop takes the same cycles with its first
       iteration read from the ITCM and with every line from the loop buffer
   * - 32-bit last instruction straddling two fetch lines
     - 0 per back edge once its length is recorded; the first back edge after LP.SETUP loses
       one fetch cycle (hidden when the fetch queue holds enough instructions)
     - not yet measured in the suite (planned ``timing_hwloop`` case): the front end marks the
       instruction's upper half in the next line; results are checked by ``hwloop_basic``

The back edge is predicted in F1: the line holding ``LPENDk`` is followed directly by the
``LPSTARTk`` line, and the speculative loop counts in the front end are reloaded with every
redirect (hardware-loop unit page), so a mispredict inside the body does not cost a second
redirect at the loop end.

The align unit's window takes the first four unconsumed halfwords of the fetch queue wherever
they lie (up to four queue lines), so D is presented two instructions whenever the queue holds
two complete instructions, at any alignment (align-unit page). The bundle is registered: the
align unit forms it at the end of the cycle before D for each issue count and D's issue count
selects one, so a line written at the end of F2 is in D in the next cycle and no figure of
this chapter depends on the register. The loop buffer's executed and lock marks are applied
one cycle after the issue (loop-buffer page); they change which lines the buffer holds, so
ITCM reads, never a cycle count. A line is never replaced while a fetch-queue entry holds it
or while it is in its mark cycle, so with lock-on-fill on every line of a loop body that the
buffer's sets can hold (no set holds more of the body's lines than it has ways) is locked by
its first execution: the body reads the ITCM only in its first iteration (a one-line body in
its first two: the fill of a line is written in the cycle after its F2), whatever other
code fills the buffer meanwhile and under any AXI slave traffic (a bank the slave takes delays
an ITCM read, never a buffer hit).

Fetch bandwidth is one 64-bit line per cycle. A body that issues two instructions per cycle
needs ``LPSTART`` on an 8-byte boundary and whole lines of instructions; otherwise the first and
last lines of every iteration are partly used and the body may become fetch-limited (the count
of cycles is still fixed for a given placement). Lines outside the TCMs come from the AXI master
port by sequential prefetch (fetch page) with up to ``Cfg.axi_max_reads`` line reads in flight
(4 at npu-control, 2 at sensor-hub). Fetch bandwidth from the AXI master port, straight-line
code: a line read holds its credit from its grant to the cycle F2 takes its data, L + 4 cycles
for a slave read latency of L cycles (AR handshake to R beat), so at most min(1, R / (L + 4))
lines per cycle with R the reads in flight. Measured at npu-control (R = 4) on 64 lines of
paired independent 32-bit instructions in AXI memory, with a program outside the suite (not
yet a timing program of make test): L = 16: 319 cycles, L = 8: 191, L = 4: 127, L = 2: 101,
L = 1: 88; at sensor-hub (R = 2): L = 16: 640, L = 4: 256, L = 1: 160. After a restart (a taken branch, a loop back edge or a redirect to an AXI line) the
first line is requested in the restart cycle and F2 takes its data from the BIU response in
the cycle it returns, as with one line read at a time.

Divide cancel and replay
========================

The integer divider (``od_div``) and the FP divide and square-root unit
(``od_fpu_divsqrt``) follow one rule, so that a divide makes progress under any interrupt
rate without delaying an entry. The unit captures, in the first E1 cycle of every divide, the
operation and both operand values (``rs1``, ``rs2``; the rounding mode of FDIV.S/FSQRT.S is
applied in W and is not part of the unit's result): the operation's tag. A flush or an
interrupt entry squashes the divide in the pipeline but not in its unit: the unit keeps
iterating on the operands it captured, detached from E1, and holds {result, valid, tag} at
the end. It also holds the result it delivered to E2 until that divide retires; when the
divide is squashed in E2 or W instead, the result stays held. A retired divide's result is
never used again and a divide that follows a delivered one in program order finds it still in
E2 or W, so a divide repeated in program order always takes its full count.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - The unit in the divide's first E1 cycle t
     - Cycles in E1 (the result goes to E2 at the end of the last)
   * - idle, or its last result retired or still in E2 or W
     - set-up in t: 18 (DIV), 28 (FDIV.S, FSQRT.S)
   * - holding a squashed operation: iterating, or done (its divide squashed in E1 after
       the result cycle, or in E2 or W)
     - the tag compared in t, the unit left as it is; same tag: the divide takes the unit's
       operation, its result in the unit's result cycle r (or at once when done), t + 1 at
       the earliest: max(2, r - t + 1) cycles; another tag: set-up in t + 1 (the squashed
       operation dropped): 19 (DIV), 29 (FDIV.S, FSQRT.S)

The compare is made on the E1 operands in t and registered; every decision of t + 1 comes
from that flop, so no forwarded value reaches the unit's register enables. An instruction
held in E1 keeps its operands, so the set-up of t + 1 after a miss reads the same values. The result depends only on the tag, so a hit takes the right
value whatever ran in between; a handler may divide (its divide with another tag drops the
squashed operation, which is then recomputed at the replay, so a handler that divides at
every entry defeats the rule below).

Forward progress: a squashed divide completes once its unit has iterated its full count from
the divide's start, in E1 or detached; then each replay that hits needs two E1 cycles and its
E2 and W cycles free of an entry. So, with handlers that do not use the same unit, a divide
retires at the first replay that leaves it four cycles (E1, E1, E2, W) before the next entry
once its count has elapsed. No entry waits for a divide: the entry table below has no
forward-progress case.

Instruction cache
=================

Specified for the instruction cache (instruction-cache page); the cache is not yet in the
fetch path of this release, so these rows hold for AXI code once it is integrated. *L* is the
slave's read latency (AR handshake to R beat), beats back to back; *k* is the word of the
32-byte line that F2 waits for (0 to 3).

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Cycles
   * - fetch word in a valid cache line (hit)
     - every row of this chapter as for the ITCM (mispredict 3, predicted-taken branch at
       most one bubble, pairing, loop back edge, interrupt entry)
   * - miss, fill buffer free: F2 word after the F2 cycle a hit would have
     - L + 2 + k
   * - further words of the missed line
     - each from the buffer or its beat; F1 holds in the cycle the waited-for beat arrives
       (as for an AXI line today)
   * - line write after a refill's last beat
     - 1 F1 cycle with no lookup
   * - miss while the fill buffer is busy
     - the refill starts in the cycle after that refill's line write; word k is presented
       L + 3 + k cycles after that start
   * - uncacheable (device) fetch word
     - L + 2 after the F2 cycle, every time (single beat, never prefetched)
   * - FENCE.I invalidate (all valid bits)
     - 0 beyond the FENCE.I row: cleared at the end of the cycle the core signals it
   * - ``ICINVA``; debug data read; each preload line's lookup
     - 1 F1 cycle with no lookup each
   * - ``ICINVSW``, ``ICCTL.INVALL``, ``ICCTL.UNLOCKALL``
     - 0: at the end of the write cycle
   * - preload of n lines, nothing else missing
     - L + 9 per line: lookup, request in the next cycle, four beats from L + 2 cycles after
       the grant, line write, one cycle to the next lookup

Interrupt entry: at most 12 cycles
==================================

Measured from the cycle c0 in which the synchronized request is first high at the interrupt
controller's input (the input synchronizer is excluded; for a software set through
``IPSET`` or ``IC_SWI``, the cycle after the store's W cycle; for the bus-error source, the
cycle of the bus interface unit's failed-write pulse) to the cycle in which the first instruction of
the handler (the instruction at the vector) is in D. The figure holds while the source is
enabled and outranks the running level and the threshold, ``mie.MEIE`` = 1, ``mstatus.MIE`` = 1
(or U mode).

.. list-table::
   :header-rows: 1
   :widths: 10 64 26

   * - Cycle
     - Action
     - Owner
   * - c0
     - edge detection or level sample; pending bit set at the end of the cycle
     - interrupt controller
   * - c1
     - resolution stage 1 from the pending, enable and effective-priority state
     - interrupt controller
   * - c2
     - resolution stage 2: winner registered
     - interrupt controller
   * - c3
     - request presented (compared with the running level and threshold); the trap unit
       takes it at W after the instructions retiring in c3 (before a CSR, system or
       loop-unit instruction in W): ``mepc``, ``mcause``, level, shadow-stack push,
       acknowledge; E2, E1, D squashed (a divide in E1 leaves its operation in its unit);
       redirect to the handler
       (``SRC_VEC.HANDLER`` or the ``mtvec`` table)
     - trap unit
   * - c4
     - F1 at the vector address; shadow stack captures the flags, the accumulators and the
       hardware-loop registers (both loops are inactive in the handler)
     - fetch
   * - c5
     - F2
     - fetch
   * - c6
     - first handler instruction in D
     - align, decode

Entry latency: 6 cycles, the same in every pipeline state:

.. list-table::
   :header-rows: 1
   :widths: 46 12 42

   * - Condition in c3
     - Added
     - Reason
   * - divide in flight (E1 held): DIV, DIVU, REM, REMU, FDIV.S, FSQRT.S
     - 0
     - squashed; its unit completes the operation and holds the result for the replay
       after the return (section "Divide cancel and replay")
   * - return to a squashed divide: the request at any cycle after the MRET, the replayed
       divide in E1 or waiting for the held result
     - 0
     - no wait: the replay holds E1 like any divide and the entry squashes it again; the
       unit keeps the operation (not measured; planned ``irq_div_return_sweep``, make test
       and make bench)
   * - MAC in E2
     - 0
     - squashed and replayed; a MAC in W completes
   * - store buffer full and draining
     - 0
     - committed entries drain in the background; the handler's first instruction is not held
   * - load in E1 stalled by a DTCM refusal, or replaying a store-buffer overlap
     - 0
     - squashed and replayed
   * - branch mispredict in E1 or redirect in flight
     - 0
     - overridden by the entry's redirect
   * - hardware-loop end in W
     - 0
     - the count update and back edge commit first; ``mepc`` = ``LPSTARTk`` (not timed by
       ``irq_latency``; checked for function by the model)
   * - CSR instruction, FENCE, FENCE.I or loop-unit instruction in W
     - 0
     - the entry is taken before it; it does not retire and is replayed after the return
       (``mepc`` = its pc). A WFI in W retires with the entry (``mepc`` = the pc after it)
   * - WFI waiting (held in W)
     - 0
     - the entry is taken in c3 with the WFI in W, which retires with it
   * - MRET in W
     - 0 or 1
     - an interrupt return tail-chains the request in its W cycle (return table below); an
       exception return retires first and the entry follows in the next W cycle
   * - exception handler of an exception taken in a handler (``SAVED`` = 1)
     - software time
     - no entry until its MRET (trap unit page, exceptions inside a handler); not covered
       by the bound
   * - another entry under way (its handler's first instruction not retired)
     - 0
     - a request that beats the entered level re-vectors that entry in c3 (late arrival:
       no new frame, the entered source withdrawn); its first handler instruction is in D
       in c6
   * - ITCM bank granted to the AXI slave at the vector fetch
     - 1
     - starvation counter at its limit in c4
   * - shadow stack full
     - 0
     - the overflow exception is taken in c3 instead; its handler's first instruction is in
       D in c6
   * - **worst case** (an exception-return MRET in W, AXI slave at the vector fetch)
     - **8**
     - 4 cycles below the 12-cycle bound, in every pipeline state above

Not covered by the bound: an exception taken in c3 by the W instruction (``MIE`` becomes 0 and
the interrupt waits for software), an issued AXI load from device memory (section "Accesses
outside the DTCMs"), and debug halt. Measured: ``irq_latency`` (make test) asserts 6 cycles for 32 entries: idle, a
divide in flight, 30 MACs in flight and the store buffer full and draining, each with the
interrupt point at 8 positions; ``make bench`` reports minimum and maximum: 6 and 6.

Interrupt return and tail-chaining: at most 8 cycles
====================================================

Measured from the first cycle MRET is in D to the cycle the first instruction of the
interrupted code, or of the tail-chained handler, is in D. MRET issues alone, from D slot 0:
when it reaches D in slot 1, behind an older instruction of its bundle (a handler whose first
instruction is at halfword 2 of its line: the MRET pairs with it), that instruction issues
alone in the first cycle (t-1 below) and the MRET is in slot 0 at t0.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Action
   * - t-1
     - only when the MRET is in D slot 1: the older instruction of the bundle issues alone
   * - t0
     - MRET in D slot 0, issues alone
   * - t1
     - E1
   * - t2
     - E2
   * - t3
     - W: the controller compares the pending sources with the level of the newest frame;
       shadow-stack pop (``mepc``, ``mcause``, ``MPIE``, ``MPP``, level, flags,
       accumulators, hardware-loop registers) and redirect to ``mepc``; or tail-chain: no pop, ``mcause`` and level
       replaced, redirect to the new vector
   * - t4
     - F1
   * - t5
     - F2
   * - t6
     - first instruction in D

Return latency:

.. list-table::
   :header-rows: 1
   :widths: 52 16 32

   * - Case
     - Cycles
     - Measured
   * - return or tail-chain, MRET first in D in slot 0
     - 6
     - ``irq_latency`` (returns), make test and make bench
   * - return or tail-chain, MRET first in D in slot 1
     - 7
     - ``irq_late_arrival`` (the tail-chain, a handler whose first instruction is at
       halfword 2; the meter checks the bound), make test
   * - ITCM bank granted to the AXI slave at t4
     - 1 more
     - not measured
   * - **worst case** (MRET in slot 1, AXI slave at t4)
     - **8**
     - at the bound

A source that becomes eligible after t3 is not tail-chained; it enters
normally after the return. An interrupt return that finds every frame spilled traps to the
refill handler instead (software time, not bounded by this figure). Measured:
``irq_latency`` (make test) asserts 6 cycles for 32 returns (MRET in slot 0); ``make bench``
reports minimum and maximum: 6 and 6. The tail-chain takes the same path; ``irq_late_arrival``
reaches it with an MRET in slot 1 (7 cycles by make bench's meter report, which checks the
8-cycle bound; no program asserts 7 exactly).

AXI slave traffic
=================

Each TCM bank arbitrates every cycle between the core (priority) and the AXI slave, from
flops only: the core's claim (``core_claim_i``, the banks the core may request this cycle)
keeps the slave off a bank, except in the slave's forced slot. A counter per bank counts
consecutive cycles in which the slave requests the bank and is refused; when it reaches
``Cfg.slv_starve_limit`` (8 in both shipped configurations) the next cycle is the slave's
forced slot on that bank, announced on ``core_refuse_o`` from a flop, and the counter clears.
A write that covers a 32-bit lane only in part is a read-merge-write whose second cycle takes
the bank (also announced on ``core_refuse_o``). In this release the core's claim is the bank
it addresses in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Quantity
     - Value
   * - slave grant guarantee, per bank
     - at least 1 cycle in every ``slv_starve_limit`` + 1 = 9; in every
       ``slv_starve_limit`` + 2 = 10 when a core sub-word store's write cycle falls on the
       forced slot (the forced slot follows it)
   * - slave grant on an unclaimed bank
     - in the request cycle, unless it is a read-merge-write's write cycle
   * - worst-case wait of a slave beat, from its TCM request to its grant (grant cycle
       included), on a bank the core claims every cycle
     - 3 x (``slv_starve_limit`` + 2) = 30 cycles in both configurations: the beat waits for
       at most one access of the other engine (the read and write engines share each TCM
       slave port by round robin, ``od_tcm_port_arb``) and at most one debugger access (the
       debugger shares the port by round robin in ``od_debug_mem``; it runs one command at a
       time, each a round trip through the debug clock domain), then its own; each of the
       three is granted within ``slv_starve_limit`` + 2 cycles (the grant guarantee above).
       A debugger that issued a second access inside that window would add
       ``slv_starve_limit`` + 2 cycles. Measured: ``od_axi_slave_tb`` (``make test``,
       unit runs) checks every beat's wait against this bound and reports the worst case
       with a read and a write burst and debugger reads on one bank that the core reads
       every cycle: 27 cycles (3 x (``slv_starve_limit`` + 1): no core read-merge-write in
       that phase)
   * - slave beat with a lane written in part (narrow or strobed beat)
     - 2 bank cycles: the next beat to the same bank waits 1 cycle
   * - cycles refused to the core by the slave, per bank
     - at most 1 in 9 cycles (the forced slot), and only after the core has claimed the bank
       8 consecutive cycles while the slave waited; 2 in 10 when the forced beat writes a lane
       in part
   * - claimed and unused bank cycle
     - idle: not given to the slave, counted as a refusal
   * - effect of a refused cycle
     - fetch: 1 lost fetch cycle (hidden by the fetch queue when it holds instructions); a
       load in E1 whose claimed banks include the refused bank: 1 stall in E1 (a dual X/Y
       load at most 1 per refused cycle, its two halves are granted together); store drain:
       waits 1 cycle
   * - banks the core claims in a cycle (given to the slave only in a starvation slot)
     - a pointer load ([p], pre- and post-modify, dual X/Y load): the banks of its addresses,
       known from flops at the start of E1, and for an access (a PLXY half) that runs into
       the next row both banks of its DTCM; a base + offset or [p + rs2] load: every bank of
       both DTCMs; the store-buffer entry at the head: its bank
   * - loop-buffer hit
     - no ITCM request, so no ITCM conflict
   * - effect on interrupt latency
     - at most 1 cycle (included above)

For the 64-tap Q15 FIR, the Y reads advance by 4 bytes per cycle (``bench_fir`` reads the
coefficients in blocks of four words per output), so the core uses each Y bank for 2
consecutive cycles out of 4 (up to 4 at the start of an output), never the 8 that trigger the
counter: a slave burst into Y DTCM uses the free bank cycles and steals none. The requirement
(at least 0.5 beats per cycle for the slave, at most 10 % core slow-down) is a measured
figure: 0.95 beats per cycle and 0.0 % slow-down (``bench_fir`` with ``+axi_traffic=incr``,
make bench).

FIR benchmark
=============

``make bench`` runs ``bench_fir`` (DSP extension) and ``bench_fir_rv32`` (the same FIR in
plain RV32IMC C) on npu-control and prints their figures, read with ``mcycle`` and
``minstret`` in the programs. ``bench_fir``: 64 taps, 256 outputs, Q15 samples in the X DTCM
and coefficients in the Y DTCM, in the two nested hardware loops: the outer loop (128
iterations) computes an even and an odd output, the inner loop (4 iterations) is 16 pairs of
one MAC2.HQ and one PLXY with post-modify of both pointers, in blocks of four pairs for each
output, software pipelined over two register sets per output so that each cycle issues one
MAC2.HQ and one PLXY. Both loop bodies are 8-byte aligned whole fetch lines (the outer body
24 lines) and fit the loop buffer. The inner loop is measured in steady state (the difference
of an 8-iteration and a 4-iteration run of the 32-instruction body, back edges included); the
ITCM reads are the testbench's count of reads of the outer body's lines after the first outer
iteration. Measured:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Measured (make bench)
   * - ``bench_fir`` inner loop
     - 128 instructions in 64 cycles: IPC 2.00, 2.00 MACs per cycle
   * - ``bench_fir`` kernel (256 outputs, 16384 MACs, with the per-output set-up, extraction
       and stores, and the inner LP.SETUP of every outer iteration)
     - 18440 instructions in 9610 cycles: IPC 1.92, 1.70 MACs per cycle
   * - ``bench_fir_rv32`` one output (inner loop)
     - 459 instructions in 400 cycles: IPC 1.15, 0.16 MACs per cycle
   * - ``bench_fir_rv32`` kernel
     - 117254 instructions in 100628 cycles: IPC 1.17
   * - kernel cycles, RV32IMC over DSP extension
     - 10.5
   * - ``bench_fir`` ITCM reads of the loop bodies after the first outer iteration
     - 0 (also with AXI slave traffic)

Debug halt and register access
==============================

In ``clk_i`` cycles on the core side of the debug unit (the debug-unit chapter adds the APB and
crossing time, 5 to 8 debug cycles per transfer). A halt is not bounded by the interrupt-entry
bound: a divide in flight completes first; an external access follows the rules of section
"Accesses outside the DTCMs" (a halt is taken before an access that has not left, abandons
an issued load from memory and waits for an issued load from device memory).

.. list-table::
   :header-rows: 1
   :widths: 46 14 40

   * - Event
     - Cycles
     - Measured from / to
   * - halt request, pipeline idle
     - 2
     - ``halt_req_o`` rises to ``halted_i`` high, with or without an instruction in D and with
       fetch disabled
   * - halt request, pipeline busy
     - 2
     - the W cycle of the last instruction in flight (or the store buffer's last drain) to
       ``halted_i``
   * - HALT_ON_RESET
     - 4
     - the first cycle out of the core reset (synchronized) to ``halted_i``; no instruction
       issues
   * - watchpoint halt after a load
     - 3
     - the W cycle in which the watched load retires to ``halted_i`` (a store: after the
       store-buffer drain)
   * - EBREAK halt, breakpoint
     - 2
     - the W cycle of the last older instruction to ``halted_i``
   * - resume, step: redirect
     - 1
     - the resume or step pulse to the front-end redirect; the first instruction is in D 3
       cycles later, as after a mispredict
   * - GPR and resume-pc access
     - 0
     - request to acknowledge (the same cycle)
   * - injected instruction with a one-cycle result (FPR, CSR, accumulator, pointer, program
       buffer)
     - 5
     - request to acknowledge, also when it raises an exception (no trap, no flush) and for
       a taken branch or jump; 6 when it flushes at W as it retires (``FENCE.I``, a CSR
       write that refetches); plus its E1 stall cycles

Measured with a probe of ``od_dbg_ctrl`` on ``debug_features`` and ``debug_run`` (the
injected accesses, the watchpoint and request halts) and on a testbench variant that holds
``fetch_enable_i`` low (the idle halt, the program load over APB and ``HALT_ON_RESET``); the
variant and the probe are not part of ``make test``. With register map version 3 the same
probe, on a variant of ``debug_features`` outside ``make test``, measured 5 cycles for
injected instructions that raise an exception (ECALL, EBREAK, C.EBREAK, MRET, the all-zero
word, a misaligned load, an absent CSR), for JAL and a taken BEQ, and 6 for ``FENCE.I``.

Performance targets
===================

.. list-table::
   :header-rows: 1
   :widths: 54 16 30

   * - Target (npu-control)
     - Bound
     - Measured
   * - 64-tap Q15 FIR over 256 samples in DTCM: MACs per cycle in the inner loop
     - 2 (16-bit)
     - 2.00: 128 MACs in 64 cycles (``bench_fir``, make bench)
   * - same: instructions per cycle in the inner loop
     - >= 1.9
     - 2.00: 128 instructions in 64 cycles (``bench_fir``, make bench)
   * - same: ITCM reads after the first iteration
     - 0
     - 0 (``bench_fir``, make bench and make test: the testbench fails the program otherwise)
   * - table-driven control-code test: instructions per cycle
     - >= 1.1
     - 1.103 (``bench_control``, make bench; byte and halfword stores take a read-merge-write)
   * - interrupt entry, worst case
     - <= 12
     - 6 in every measured state (``irq_latency``, make test and make bench); 8 by the
       table above, in every state the requirement names (a divide in flight or replayed
       after a return included)
   * - interrupt return, worst case
     - <= 8
     - 6 (``irq_latency``, make test and make bench)
   * - AXI slave bursts into Y DTCM during the FIR: beats per cycle
     - >= 0.5
     - 0.95: 4547 write and 4619 read beats in the 9610-cycle kernel (``bench_fir`` with
       ``+axi_traffic=incr``, make bench)
   * - same: core slow-down
     - <= 10 %
     - 0.0 %: 9610 cycles with and without the traffic (make bench)
