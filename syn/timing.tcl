# Static timing of the synthesized netlist at the ASAP7 slow corner, before placement (OpenROAD,
# with OpenSTA inside). Clocks are ideal and there is no wire parasitic yet. High-fanout nets
# (resets, TCM macro address and data buses) are unbuffered after synthesis, so repair_design
# buffers them first; no cell is resized for timing. Paths to data pins only: recovery and
# removal checks of the asynchronous resets are left to the placed design. Reads the
# environment set by the Makefile: OD_LIBS (Liberty files), OD_ODB (netlist database of the
# flow's synthesis step), OD_SDC, and OD_ROOT (the repository: the SDC sources syn/od_cdc.tcl).
foreach lib $::env(OD_LIBS) {
  read_liberty $lib
}
read_db $::env(OD_ODB)
read_sdc $::env(OD_SDC)
# Design rule of the flow: no net drives more than 16 pins, so that the high-fanout nets are
# buffered before timing (the placed design repairs them again with wire parasitics).
set_max_fanout 16 [current_design]
repair_design -pre_placement

puts "section: endpoints of the worst setup paths, core clock"
report_checks -path_group core_clk -path_delay max -format end -group_path_count 20
puts "section: worst setup path, core clock"
report_checks -path_group core_clk -path_delay max -digits 1 -fields {fanout}
puts "section: worst setup path, debug clock"
report_checks -path_group dbg_clk -path_delay max -digits 1
puts "section: worst hold slack"
report_worst_slack -min -digits 1
puts "section: end"
