# Placement of a unit's RAM macros (MACRO_PLACEMENT_TCL in syn/pnr.mk): the TCM banks' macros
# in rows, in the order of their instance names (bank, lane, then macro), centred in the core,
# with the platform's halo (MACRO_PLACE_HALO) kept free on each side, so that two neighbours
# are at least two halos apart. A fixed grid replaces the automatic macro placer, which found
# no tiling for sixteen narrow macros whose halos cover most of the core.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set core [$block getCoreArea]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] [[$inst getMaster] getWidth] \
      [[$inst getMaster] getHeight]]
  }
}
set macros [lsort -dictionary -index 0 $macros]
if {[llength $macros] > 0} {
  # One grid cell fits the largest macro (the sensor-hub TCMs mix fakeram7_256x32 data macros
  # with narrower fakeram_512x8 check-bit macros); each macro sits at its cell's lower left.
  set width 0
  set height 0
  foreach m $macros {
    set width [expr {max($width, [lindex $m 1])}]
    set height [expr {max($height, [lindex $m 2])}]
  }
  # The macro's power pins are M4 bars across its width, joined to the platform's vertical M5
  # power straps (pitch 5.4 um from the core's left edge, VDD 0.3 um and VSS 0.492 um into
  # each pitch): a macro starting on a multiple of the strap pitch has both straps over it.
  set strap_pitch [expr {round(5.4 * $dbu)}]
  set pitch_x [expr {$width + 2 * $halo_x * $dbu}]
  set pitch_x [expr {int(ceil(double($pitch_x) / $strap_pitch)) * $strap_pitch}]
  set pitch_y [expr {$height + 2 * $halo_y * $dbu}]
  set core_w [expr {[$core xMax] - [$core xMin]}]
  set core_h [expr {[$core yMax] - [$core yMin]}]
  # As few rows as the core width allows, filled evenly.
  set max_cols [expr {int($core_w / $pitch_x)}]
  if {$max_cols < 1} {
    error "pnr_macros: a macro with its halos is wider than the core"
  }
  set rows [expr {int(ceil(double([llength $macros]) / $max_cols))}]
  set cols [expr {int(ceil(double([llength $macros]) / $rows))}]
  if {$rows * $pitch_y > $core_h} {
    error "pnr_macros: [llength $macros] macros with halos do not fit the core"
  }
  # Rows of ASAP7: 0.27 um high (the strap pitch is a multiple of the 0.054 um site).
  set row_y [expr {round(0.27 * $dbu)}]
  set x0 [expr {[$core xMin] + ($core_w - $cols * $pitch_x) / 2 + $halo_x * $dbu}]
  set x0 [expr {int(ceil(double($x0 - [$core xMin]) / $strap_pitch)) * $strap_pitch}]
  set x0 [expr {[$core xMin] + $x0}]
  if {$x0 + ($cols - 1) * $pitch_x + $width > [$core xMax]} {
    error "pnr_macros: the macro columns do not fit the core on the strap pitch"
  }
  set y0 [expr {[$core yMin] + ($core_h - $rows * $pitch_y) / 2 + $halo_y * $dbu}]
  set i 0
  foreach m $macros {
    set x [expr {$x0 + ($i % $cols) * $pitch_x}]
    set y [expr {$y0 + ($i / $cols) * $pitch_y}]
    set y [expr {($y / $row_y) * $row_y}]
    place_macro -macro_name [lindex $m 0] -location [list [expr {double($x) / $dbu}] \
      [expr {double($y) / $dbu}]] -orientation R0
    incr i
  }
}
