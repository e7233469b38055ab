// od_axi_slave_tb_pkg: classes and shared state of the AXI slave unit test.
//
// The transaction and memory-model classes, the one model instance, the queue through which
// the test hands directed transactions to the master, the byte ranges whose content a reset
// under traffic left undefined, and the error count.
package od_axi_slave_tb_pkg;
  `include "od_axi_slave_tb_txn.svh"
  `include "od_axi_slave_tb_model.svh"

od_axi_slave_tb_model model;
  od_axi_slave_tb_txn directed_q[$];
  int unsigned dirty_lo[$];
  int unsigned dirty_hi[$];
  int unsigned errors = 0;
  longint unsigned reads_done = 0;
  longint unsigned writes_done = 0;
  longint unsigned slverr_seen = 0;
  longint unsigned refused_seen = 0;  // responses of bursts the protocol forbids
  // what the random traffic covered
  longint unsigned cov_burst_size[4][8];
  longint unsigned cov_unaligned = 0;
  longint unsigned cov_ar_stall = 0;
  longint unsigned cov_aw_stall = 0;
  int unsigned cov_rd_max = 0;
  int unsigned cov_wr_max = 0;

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors >= 20) $fatal(1, "od_axi_slave_tb: too many errors");
  endfunction
endpackage
