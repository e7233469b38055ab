// od_mac_tb_pkg: classes, names and reference-model imports of the MAC unit test.
//
// Operation kinds (custom-0 table of the DSP extension chapter), stimulus burst kinds,
// coverage scenario events, the DPI-C functions of the reference-model shim (od_mac_ref.cc)
// and the classes: transaction, generator, per-cycle control and observation records,
// coverage, driver, monitor, scoreboard and environment.
package od_mac_tb_pkg;
  import od_pkg::*;

  // custom-0 operations; the multiply-accumulate forms in sub order, then ACC.* in sub order,
  // then the forms of the Q31 fractional mode, the dot products and SAD
  typedef enum int unsigned {
    K_MAC2_H   = 0,
    K_MSU2_H   = 1,
    K_MUL2_H   = 2,
    K_MAC2_HQ  = 3,
    K_MSU2_HQ  = 4,
    K_MUL2_HQ  = 5,
    K_DOT4_B   = 6,
    K_DOT4_BSU = 7,
    K_ACC_CLR  = 8,
    K_ACC_WLO  = 9,
    K_ACC_WHI  = 10,
    K_ACC_SRA  = 11,
    K_ACC_SLL  = 12,
    K_ACC_ADD  = 13,
    K_ACC_EXT  = 14,
    // accumulator round, packed extract and the Q31 multiply-high into a GPR
    K_ACC_RND  = 15,
    K_ACC_EXTP = 16,
    K_MULHR    = 17,
    K_MULHRC   = 18,
    // Q31 x Q15 (funct3 100/101) in sub order
    K_MACWL_Q  = 19,
    K_MACWH_Q  = 20,
    K_MSUWL_Q  = 21,
    K_MSUWH_Q  = 22,
    K_MACRWL_Q = 23,
    K_MACRWH_Q = 24,
    K_MACCWL_Q = 25,
    K_MACCWH_Q = 26,
    // dot products, SAD and Q31 x Q31 (funct3 110/111) in sub order
    K_DOT4_BUU = 27,
    K_DOT2_HBL = 28,
    K_DOT2_HBH = 29,
    K_SADA_BU  = 30,
    K_MACWW_Q  = 31,
    K_MSUWW_Q  = 32,
    K_MULWW_Q  = 33
  } od_mac_tb_kind_e;
  localparam int NumKind = 34;
  // legal operation x format x rounding x saturation combinations (od_mac_tb_coverage)
  localparam int NumCombo = 75;

  typedef enum int unsigned {
    B_RANDOM        = 0,
    B_CHAIN         = 1,
    B_GUARD         = 2,
    B_EXT_AFTER_MAC = 3,
    B_EXT_SWEEP     = 4,
    B_ACC_OPS       = 5,
    B_SPEC          = 6,
    B_Q31           = 7
  } od_mac_tb_burst_e;
  localparam int NumBurst = 8;

  typedef enum int unsigned {
    EV_E1_STALL         = 0,   // operation held in E1 (e1_en_i low)
    EV_E2_STALL         = 1,   // operation held in E2 (e2_en_i low)
    EV_E2_KILL          = 2,   // operation squashed in E2
    EV_W_KILL           = 3,   // operation squashed in W
    EV_W_KILL_E2_KILL   = 4,   // W kill with an operation in E2, killed with it
    EV_E1_SQUASH        = 5,   // operation dropped in E1 (e1_valid_i lowered)
    EV_KILL_E2_ENTER    = 6,   // E2 kill in the cycle an operation enters E2
    EV_RESTORE          = 7,   // accumulator restore
    EV_RESTORE_E1_BUSY  = 8,   // restore with an operation in E1
    EV_RESTORE_W_KILLED = 9,   // restore in the cycle a W operation is killed
    EV_RESET_TRAFFIC    = 10,  // reset with operations in flight
    EV_FORWARD          = 11,  // operation read an accumulator forwarded from W
    EV_EXT_AFTER_MAC    = 12,  // ACC.EXT forwarded from a multiply-accumulate in W
    EV_GUARD_31         = 13,  // wrapping accumulate left the 32-bit range (guard bits)
    EV_WRAP_39          = 14,  // accumulate wrapped at 2^39
    EV_SAT_CLAMP        = 15,  // saturating accumulate clamped (V)
    EV_EXT_CLAMP        = 16   // ACC.EXT clamped (V)
  } od_mac_tb_event_e;
  localparam int NumEvent = 17;

  // the clock period is 2500 ps; inputs change at the falling edge, outputs are sampled a
  // quarter period later
  localparam int unsigned SampleDelayPs = 625;

  // Random value in [lo, hi] from the simulator's generator (seeded by +seed).
  function automatic int unsigned urand(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  import "DPI-C" function int od_mac_ref_init();
  import "DPI-C" function void od_mac_ref_set_acc(
    input int unsigned idx,
    input longint unsigned value
  );
  import "DPI-C" function longint unsigned od_mac_ref_get_acc(input int unsigned idx);
  import "DPI-C" function int od_mac_ref_exec(
    input  int unsigned insn,
    input  int unsigned a,
    input  int unsigned b,
    output int unsigned gpr,
    output int unsigned z,
    output int unsigned n,
    output int unsigned v
  );

  `include "od_mac_tb_txn.svh"
  `include "od_mac_tb_gen.svh"
  `include "od_mac_tb_ctrl.svh"
  `include "od_mac_tb_obs.svh"
  `include "od_mac_tb_coverage.svh"
  `include "od_mac_tb_driver.svh"
  `include "od_mac_tb_monitor.svh"
  `include "od_mac_tb_scoreboard.svh"
  `include "od_mac_tb_env.svh"
endpackage
