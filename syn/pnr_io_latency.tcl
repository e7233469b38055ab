# Hook of the flow's clock-tree step (POST_CTS_TCL in syn/pnr.mk, which also sets
# SKIP_CTS_REPAIR_TIMING so that the flow's own repair does not run before it). After the clock
# tree is built, the port delays of syn/pnr.sdc are moved to the clock edge at the unit's
# registers: the latency of the virtual clocks core_io and dbg_io is set to the mean of the
# smallest and largest propagated clock latency at the unit's sinks of core_clk and dbg_clk
# (rise to rise). Then setup and hold are repaired as the flow's step would, and the cells
# placed again. The latency is written into the step's SDC, so routing and the final report
# time the ports the same way. A clock whose latency report cannot be read stops the run.

proc od_io_latency { clk } {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks $clk]
  set rpt [sta::redirect_string_end]
  # The first "latency" total line of the report is rise to rise: "MIN MAX latency".
  foreach line [split $rpt "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency\s*$} $line -> lmin lmax]} {
      return [expr {($lmin + $lmax) / 2.0}]
    }
  }
  error "pnr_io_latency: no latency line in the report of clock $clk:\n$rpt"
}

# The latencies are those of the built tree: the real clocks are propagated from here on (the
# later steps of the flow propagate them too).
set_propagated_clock [get_clocks -quiet {core_clk dbg_clk}]
foreach {clk io} {core_clk core_io dbg_clk dbg_io} {
  if {[llength [get_clocks -quiet $io]] == 0} {
    continue
  }
  set lat [od_io_latency $clk]
  puts "pnr_io_latency: $io latency [format %.1f $lat] ps (register clock latency of $clk)"
  set_clock_latency $lat [get_clocks $io]
}

estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
