# Timing constraints of the Omaha-DSP core complex (od_top and od_top_sensor_hub).
# ASAP7 units: picoseconds. Core and AXI clock 400 MHz; debug (APB) clock 100 MHz.

set core_period 2500
set dbg_period 10000
# Share of the period that the SoC side of a port consumes, before and after the core.
set io_share 0.3

create_clock -name core_clk -period $core_period [get_ports clk_i]
create_clock -name dbg_clk -period $dbg_period [get_ports dbg_clk_i]

# The two clocks have no phase relation; every crossing goes through the common-cell
# synchronizers (od_sync, od_pulse_cdc, od_handshake_cdc). The data of a crossing must settle
# within one period of the destination clock, before the synchronized handshake lets the
# destination sample it: a maximum delay of one destination period on the data path alone,
# clock latency left out (-ignore_clock_latency, OpenSTA's form of a datapath-only maximum
# delay; an asynchronous clock group would cut these paths instead of bounding them). The
# destination samples the data only after the handshake has passed the synchronizer, so a hold
# check between the clocks has no meaning.
set_max_delay $dbg_period -ignore_clock_latency -from [get_clocks core_clk] \
  -to [get_clocks dbg_clk]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks dbg_clk] \
  -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks dbg_clk]
set_false_path -hold -from [get_clocks dbg_clk] -to [get_clocks core_clk]

set dbg_ports [get_ports {apb_req_i* apb_resp_o*}]
set async_inputs [get_ports {rst_ni dbg_rst_ni irq_i*}]
set core_inputs [delete_from_list [all_inputs -no_clocks] [concat $dbg_ports $async_inputs]]
set core_outputs [delete_from_list [all_outputs] $dbg_ports]

set_input_delay [expr {$core_period * $io_share}] -clock core_clk $core_inputs
set_output_delay [expr {$core_period * $io_share}] -clock core_clk $core_outputs
set_input_delay [expr {$dbg_period * $io_share}] -clock dbg_clk \
  [get_ports {apb_req_i*}]
set_output_delay [expr {$dbg_period * $io_share}] -clock dbg_clk \
  [get_ports {apb_resp_o*}]

# Asynchronous inputs: the resets are asserted asynchronously and released through
# od_reset_sync; the interrupt sources are sampled through od_sync. Their input delays are
# given for the flow's port checks, and the paths to the first synchronizer flop are false.
set_input_delay [expr {$core_period * $io_share}] -clock core_clk $async_inputs
set_false_path -from $async_inputs
