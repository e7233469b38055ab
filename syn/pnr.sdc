# Timing constraints of one unit of the sensor-hub configuration laid out on its own (make pnr):
# od_tcm, od_axi_slave, od_biu, od_irq_ctrl, od_debug, od_fetch, od_align and the parts of
# od_core. ASAP7 units: picoseconds. Core and AXI clock 400 MHz; debug (APB) clock 100 MHz.
set core_period 2500
set dbg_period 10000

# Every port between two units is one path split in two: the launching flop and logic in one
# unit, the wires and select logic of od_top, and the capturing logic in the other. The far
# side of each port (the other unit and the top-level wiring) is given 30% of the period, the
# share the SoC side of od_top's own ports is given in od_top.sdc; interfaces between units
# are registered on at least one side, so the other side keeps the rest.
set io_share 0.3

# Hold budget of a port between units: a unit's output changes no earlier than hold_budget
# after the clock edge at its registers, at the fast corner, and its neighbour's input is timed
# for hold with that arrival. The two checks compose into the hold check of the whole path
# (with the clock uncertainty counted once, on the receiving side), so a path between two units
# laid out separately is timed for hold by the pair: outputs get a minimum output delay of
# clk_uncertainty - hold_budget (the hold check then asks for an arrival of at least
# hold_budget), inputs a minimum input delay of hold_budget.
set hold_budget 25

# Port delays are given against the clock edge at the unit's registers, as od_top's clock tree
# delivers the edge to the registers of every unit at the same time: they refer to the virtual
# clocks core_io and dbg_io, whose latency the flow sets after clock-tree synthesis to the
# unit's register clock latency (syn/pnr_io_latency.tcl); before that every clock is ideal and
# the latency is 0.

# Clock tree and jitter margin, and the drive and load of a port: a unit's inputs are driven
# and its outputs loaded by ordinary cells of the neighbouring unit.
set clk_uncertainty 50
set port_driver BUFx2_ASAP7_75t_R
set port_load 3.0

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name core_io -period $core_period
set dbg_clk_port [get_ports -quiet dbg_clk_i]
set has_dbg [expr {[llength $dbg_clk_port] > 0}]
if {$has_dbg} {
  create_clock -name dbg_clk -period $dbg_period $dbg_clk_port
  create_clock -name dbg_io -period $dbg_period
}
set_clock_uncertainty $clk_uncertainty [all_clocks]

# Ports of the debug clock domain: the APB slave port and its reset (od_debug only).
set dbg_inputs [get_ports -quiet {apb_req_i* dbg_rst_ni}]
set dbg_outputs [get_ports -quiet {apb_resp_o*}]
# Interrupt sources enter od_irq_ctrl unsynchronized and go to od_sync first.
set async_inputs [get_ports -quiet {irq_i*}]
set core_inputs [all_inputs -no_clocks]
if {[llength $dbg_inputs] > 0} {
  set core_inputs [delete_from_list $core_inputs $dbg_inputs]
}
if {[llength $async_inputs] > 0} {
  set core_inputs [delete_from_list $core_inputs $async_inputs]
}
set core_outputs [all_outputs]
if {[llength $dbg_outputs] > 0} {
  set core_outputs [delete_from_list $core_outputs $dbg_outputs]
}

# The resets rst_ni and dbg_rst_ni of a unit come from the od_reset_sync flops of od_top and are
# released synchronously: they are timed like data (recovery and removal).
set_input_delay -max [expr {$core_period * $io_share}] -clock core_io $core_inputs
set_output_delay -max [expr {$core_period * $io_share}] -clock core_io $core_outputs
set_input_delay -min $hold_budget -clock core_io $core_inputs
set_output_delay -min [expr {$clk_uncertainty - $hold_budget}] -clock core_io $core_outputs
if {$has_dbg} {
  set_input_delay -max [expr {$dbg_period * $io_share}] -clock dbg_io $dbg_inputs
  set_output_delay -max [expr {$dbg_period * $io_share}] -clock dbg_io $dbg_outputs
  set_input_delay -min $hold_budget -clock dbg_io $dbg_inputs
  set_output_delay -min [expr {$clk_uncertainty - $hold_budget}] -clock dbg_io $dbg_outputs
}
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# The interrupt sources have no phase relation to clk_i; their path to the first synchronizer
# flop is false. The input delay is given for the flow's port checks.
if {[llength $async_inputs] > 0} {
  set_input_delay -max [expr {$core_period * $io_share}] -clock core_io $async_inputs
  set_input_delay -min $hold_budget -clock core_io $async_inputs
  set_false_path -from $async_inputs
}

# Clock-domain crossings (od_debug): one constraint per crossing with its reason
# (syn/od_cdc.tcl). Each reset reaches the other clock domain only as the asynchronous clear
# of the capture stage of an od_reset_clear_sync in od_debug's od_reset_cdc (u_xclr), whose
# output is used only through an od_sync: the paths from the two reset ports into them are
# false. Every other use of the two resets is in their own clock domain and timed as recovery
# and removal (above).
# The whole sensor-hub top (make gates) is synthesized with this file too: od_debug is then
# found inside it.
if {$has_dbg} {
  source $::env(OD_ROOT)/syn/od_cdc.tcl
  set od_debug [od_debug_path {"" u_top/u_debug/ u_debug/}]
  od_debug_crossings $od_debug $core_period $dbg_period
  set_false_path -from [get_ports {rst_ni dbg_rst_ni}] \
    -to [od_cells ${od_debug}u_xclr/u_*_peer_rst/u_capture/chain_q*]
}
