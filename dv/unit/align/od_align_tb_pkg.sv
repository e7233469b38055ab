// od_align_tb_pkg: classes of the align unit's testbench, in dependency order.
package od_align_tb_pkg;
  import od_pkg::*;
  `include "od_align_line.svh"
  `include "od_align_stream_gen.svh"
  `include "od_align_fetch_driver.svh"
  `include "od_align_issue_consumer.svh"
  `include "od_align_flush_gen.svh"
  `include "od_align_model.svh"
  `include "od_align_coverage.svh"
  `include "od_align_scoreboard.svh"
endpackage
