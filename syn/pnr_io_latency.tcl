# Hook of the flow's clock-tree step (POST_CTS_TCL in syn/pnr.mk, which also sets
# SKIP_CTS_REPAIR_TIMING so that the flow's own repair does not run before it). After the clock
# tree is built, the port delays of syn/pnr.sdc are moved to the clock edge at the unit's
# registers: in each corner the unit's register clock latency is the mean of the smallest and
# largest propagated latency at the sinks of core_clk (dbg_clk), rise to rise, and the virtual
# clock core_io (dbg_io) takes the largest of these over the corners for setup (-max) and the
# smallest for hold (-min), so the fast corner's hold checks of the ports use the fast corner's
# tree; at the slow corner that hold figure is pessimistic by the difference of the two trees,
# which the repair pays in buffers on the input paths (a buffer allowance of 50% of the cells,
# the flow's default being 20%). Then setup and hold are repaired as the flow's step would, and
# the cells placed again.
# The latencies are written into the step's SDC, so routing and the final report time the
# ports the same way. A latency report that cannot be read stops the run.

proc od_io_latency {clk scene} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks $clk] -scenes $scene
  set rpt [sta::redirect_string_end]
  # The first "latency" total line of the report is rise to rise: "MIN MAX latency".
  foreach line [split $rpt "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> lmin lmax]} {
      return [expr {($lmin + $lmax) / 2.0}]
    }
  }
  error "pnr_io_latency: no latency line in the report of clock $clk, corner $scene:\n$rpt"
}

# The latencies are those of the built tree: the real clocks are propagated from here on (the
# later steps of the flow propagate them too).
set_propagated_clock [get_clocks -quiet {core_clk dbg_clk}]
foreach {clk io} {core_clk core_io dbg_clk dbg_io} {
  if {[llength [get_clocks -quiet $io]] == 0} {
    continue
  }
  set lats {}
  foreach scene [sta::scenes] {
    set lat [od_io_latency $clk $scene]
    puts "pnr_io_latency: $clk register clock latency [format %.1f $lat] ps in corner $scene"
    lappend lats $lat
  }
  set lats [lsort -real $lats]
  set_clock_latency -max [lindex $lats end] [get_clocks $io]
  set_clock_latency -min [lindex $lats 0] [get_clocks $io]
}

estimate_parasitics -placement
repair_timing_helper -max_buffer_percent 50
detailed_placement
check_placement -verbose
