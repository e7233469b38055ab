# Hook of the flow's final report (POST_FINAL_REPORT_TCL in syn/pnr.mk): after extraction of
# the routed unit, writes REPORTS_DIR/6_corners.rpt with the worst setup and hold slack of each
# corner (the flow's own report gives the worst over all corners) and the signal nets that
# connect two or more pins but have no routed wire.
set rpt [open $::env(REPORTS_DIR)/6_corners.rpt w]
# Slack in ps (OpenSTA returns seconds); the corners are the scenes of CORNERS.
foreach name [sta::scenes] {
  set scene [sta::find_scene $name]
  puts $rpt [format "corner %s setup_ws %.1f hold_ws %.1f" $name \
    [expr {[sta::worst_slack_scene $scene max] * 1e12}] \
    [expr {[sta::worst_slack_scene $scene min] * 1e12}]]
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $rpt "unrouted_nets $unrouted"
close $rpt
