# Timing constraints of the Omaha-DSP core complex (od_top and od_top_sensor_hub).
# ASAP7 units: picoseconds. Core and AXI clock 400 MHz; debug (APB) clock 100 MHz.

set core_period 2500
set dbg_period 10000
# Share of the period that the SoC side of a port consumes, before and after the core.
set io_share 0.3
# Hold budget at the SoC boundary (integration chapter, "Timing constraints"): an output of the
# core complex changes no earlier than hold_budget after the clock edge at the fast corner
# (minimum output delay clk_uncertainty - hold_budget, the uncertainty counted on the receiving
# side), and an input is timed for hold with the SoC's output changing hold_budget after the
# edge (minimum input delay).
set hold_budget 25

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period [get_ports dbg_clk_i]

# Clock tree and jitter margin, and the drive and load of a port (the values of the layout's
# syn/pnr.sdc): the SoC drives the inputs and loads the outputs with ordinary cells.
set clk_uncertainty 50
set port_driver BUFx2_ASAP7_75t_R
set port_load 3.0
set_clock_uncertainty $clk_uncertainty [all_clocks]

set dbg_ports [get_ports {apb_req_i* apb_resp_o*}]
set async_inputs [get_ports {rst_ni dbg_rst_ni irq_i*}]
set core_inputs [delete_from_list [all_inputs -no_clocks] [concat $dbg_ports $async_inputs]]
set core_outputs [delete_from_list [all_outputs] $dbg_ports]

set_input_delay -max [expr {$core_period * $io_share}] -clock core_clk $core_inputs
set_output_delay -max [expr {$core_period * $io_share}] -clock core_clk $core_outputs
set_input_delay -min $hold_budget -clock core_clk $core_inputs
set_output_delay -min [expr {$clk_uncertainty - $hold_budget}] -clock core_clk $core_outputs
set_input_delay -max [expr {$dbg_period * $io_share}] -clock dbg_clk [get_ports {apb_req_i*}]
set_output_delay -max [expr {$dbg_period * $io_share}] -clock dbg_clk [get_ports {apb_resp_o*}]
set_input_delay -min $hold_budget -clock dbg_clk [get_ports {apb_req_i*}]
set_output_delay -min [expr {$clk_uncertainty - $hold_budget}] -clock dbg_clk \
  [get_ports {apb_resp_o*}]

# Asynchronous inputs: the resets are asserted asynchronously and released through
# od_reset_sync; the interrupt sources are sampled through od_sync. Their input delays are
# given for the flow's port checks, and the paths to the first synchronizer flop are false.
set_input_delay -max [expr {$core_period * $io_share}] -clock core_clk $async_inputs
set_input_delay -min $hold_budget -clock core_clk $async_inputs
set_false_path -from $async_inputs
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# Clock-domain crossings of the debug unit, one constraint each with its reason
# (syn/od_cdc.tcl). od_top_sensor_hub holds od_top as u_top.
source $::env(OD_ROOT)/syn/od_cdc.tcl
set od_debug [od_debug_path {u_debug/ u_top/u_debug/}]
od_debug_crossings $od_debug $core_period $dbg_period

# Reset synchronizer inputs. Each synchronized reset reaches the other clock domain only as
# the asynchronous clear of the capture stage of an od_reset_clear_sync in od_debug's
# od_reset_cdc (u_xclr), whose output is used only through an od_sync: the paths from the top
# level's reset synchronizers into them are false (like the raw resets into those, above).
set od_top_path [string range $od_debug 0 end-[string length u_debug/]]
set_false_path -from [od_cells ${od_top_path}u_rst_sync_*/chain_q*] \
  -to [od_cells ${od_debug}u_xclr/u_*_peer_rst/u_capture/chain_q*]
