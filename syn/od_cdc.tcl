# Clock-domain crossings of the debug unit (od_debug), sourced by syn/od_top.sdc and
# syn/pnr.sdc. The core and debug clocks have no phase relation; each crossing goes through a
# common cell (rtl/common) and gets its own constraint here. Any other path between the two
# clocks stays timed as a path of one clock (edges 2500 ps apart), so a crossing that
# bypasses the common cells shows as a violation instead of being covered by a blanket
# exception. Maximum delays are on the data path alone (-ignore_clock_latency, OpenSTA's
# datapath-only form); a destination samples a crossing only after a synchronizer, so no
# hold check applies on these paths.

# Cells by hierarchical path, instances separated by /. A module below the flow's keep size
# is flattened into its parent, its cells then named with . between the instance names, so
# each separator from the right may also be a dot. A path that matches no cell is an error: a
# constraint that constrains nothing would leave its crossing timed as one clock.
proc od_cells {path} {
  set parts [split $path /]
  set n [llength $parts]
  for {set k 0} {$k < $n} {incr k} {
    set pattern [join [lrange $parts 0 [expr {$n - 1 - $k}]] /]
    if {$k > 0} {
      append pattern . [join [lrange $parts [expr {$n - $k}] end] .]
    }
    set cells [get_cells -quiet $pattern]
    if {[llength $cells] > 0} {
      return $cells
    }
  }
  error "syn/od_cdc.tcl: no cell matches $path"
}

# The path of od_debug's instance with its trailing / among the candidates (for example "" when
# od_debug is the design itself, u_debug/ in od_top, u_top/u_debug/ in od_top_sensor_hub).
proc od_debug_path {candidates} {
  foreach dbg $candidates {
    if {![catch {od_cells ${dbg}u_cmd_cdc/src_req_q*}]} {
      return $dbg
    }
  }
  error "syn/od_cdc.tcl: od_debug found at none of: $candidates"
}

# The source data register of an od_handshake_cdc instance: src_data_q, or, where synthesis
# names the register after the output it drives (dst_data_o = src_data_q), dst_data_o.
proc od_cdc_data {cdc} {
  if {![catch {od_cells ${cdc}/src_data_q*} cells]} {
    return $cells
  }
  return [od_cells ${cdc}/dst_data_o*]
}

# The clocks of a domain (core or dbg): its clock and, where the SDC refers port delays to one
# (syn/pnr.sdc), its virtual port clock, so a crossing word that reaches an output port of the
# destination domain combinationally has the crossing's constraint too.
proc od_domain {name} {
  return [get_clocks -quiet [list ${name}_clk ${name}_io]]
}

proc od_crossing {from to period} {
  set_max_delay $period -ignore_clock_latency -from $from -to $to
  set_false_path -hold -from $from -to $to
}

# dbg: path of od_debug's instance with its trailing / ("" when od_debug is the design).
proc od_debug_crossings {dbg core_period dbg_period} {
  # Debug commands, APB to core (od_handshake_cdc u_cmd_cdc): the command word and its tag
  # (the request toggle value that presents it, compared with the synchronized request) are
  # held from the source handshake until the acknowledge returns, so they only have to settle
  # within one core period before the synchronized request lets the core sample them; the
  # request toggle into its synchronizer within one core period, the acknowledge toggle back
  # within one debug period.
  od_crossing [od_cdc_data ${dbg}u_cmd_cdc] [od_domain core] $core_period
  od_crossing [od_cells ${dbg}u_cmd_cdc/src_tag_q*] [od_domain core] $core_period
  od_crossing [od_cells ${dbg}u_cmd_cdc/src_req_q*] \
    [od_cells ${dbg}u_cmd_cdc/u_sync_req/meta_q*] $core_period
  od_crossing [od_cells ${dbg}u_cmd_cdc/dst_ack_q*] \
    [od_cells ${dbg}u_cmd_cdc/u_sync_ack/meta_q*] $dbg_period
  # Debug responses and status, core to APB (od_handshake_cdc u_rsp_cdc): the same protocol
  # the other way, the word within one debug period.
  od_crossing [od_cdc_data ${dbg}u_rsp_cdc] [od_domain dbg] $dbg_period
  od_crossing [od_cells ${dbg}u_rsp_cdc/src_tag_q*] [od_domain dbg] $dbg_period
  od_crossing [od_cells ${dbg}u_rsp_cdc/src_req_q*] \
    [od_cells ${dbg}u_rsp_cdc/u_sync_req/meta_q*] $dbg_period
  od_crossing [od_cells ${dbg}u_rsp_cdc/dst_ack_q*] \
    [od_cells ${dbg}u_rsp_cdc/u_sync_ack/meta_q*] $core_period
  # HALT_ON_RESET, a level written by the APB side and synchronized into the core clock
  # (od_sync u_hor_sync): into the first synchronizer flop within one core period.
  od_crossing [od_cells ${dbg}ctrl_hor_q*] [od_cells ${dbg}u_hor_sync/meta_q*] $core_period
  # Crossing clear (od_reset_cdc u_xclr): the held and seen levels of each side, each held
  # until the other side's synchronized answer: into the first synchronizer flop within one
  # destination period (a: core side, b: APB side).
  od_crossing [concat [od_cells ${dbg}u_xclr/a_held_q*] [od_cells ${dbg}u_xclr/a_seen_q*]] \
    [od_cells ${dbg}u_xclr/u_b_sync/meta_q*] $dbg_period
  od_crossing [concat [od_cells ${dbg}u_xclr/b_held_q*] [od_cells ${dbg}u_xclr/b_seen_q*]] \
    [od_cells ${dbg}u_xclr/u_a_sync/meta_q*] $core_period
}
