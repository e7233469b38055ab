// od_mac_tb_ctrl: what the driver applied to the MAC unit in one cycle, for the scoreboard.
//
// The operation in W this cycle (null for a bubble) and whether it commits (no w_kill_i), the
// accumulator restore and its data, and whether reset was asserted in the cycle. The driver
// derives the W occupancy from the unit's stated timing, never from its outputs.
class od_mac_tb_ctrl;
  longint unsigned cycle;
  bit              in_reset;
  od_mac_tb_txn    w_txn;
  bit              w_commit;
  bit              restore;
  bit [ACC_W-1:0]  restore_data [NUM_ACC];
endclass
