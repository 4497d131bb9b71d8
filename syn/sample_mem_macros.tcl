# Ring macro array of nd_sample_mem

# Array shape from syn/config.mk, and spacing in microns
set columns $::env(ND_SMEM_COLUMNS)
set rows $::env(ND_SMEM_ROWS)
set pin_channel 20.0
set row_channel 10.8
set bottom_margin 10.8

# Read the core and the placement grid
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set row [lindex [$block getRows] 0]
set site_width [expr {double([[$row getSite] getWidth]) / $dbu}]
set row_height [expr {double([[$row getSite] getHeight]) / $dbu}]

proc snap_up {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

# Collect the ring macros in bank order
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_256x256"} {
    continue
  }
  if {![regexp {g_bank\\?\[(\d+)\\?\]} [$inst getName] -> bank]} {
    utl::error FLW 901 "ring macro [$inst getName] has no bank number"
  }
  lappend macros [list $bank $inst]
}
set macros [lsort -integer -index 0 $macros]
set slots [expr {$columns * $rows}]
if {[llength $macros] > $slots || [llength $macros] <= $slots - $columns} {
  utl::error FLW 902 "found [llength $macros] ring macros for $rows rows of $columns"
}

# Space the columns and rows on the site and row grid
set master [[lindex $macros 0 1] getMaster]
set macro_width [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set column_pitch [snap_up [expr {$macro_width + $pin_channel}] $site_width]
set row_pitch [snap_up [expr {$macro_height + $row_channel}] $row_height]
set first_x [expr {$core_x + [snap_up $pin_channel $site_width]}]
set first_y [expr {$core_y + [snap_up $bottom_margin $row_height]}]

# Check that the array fits in the core
set array_right [expr {$first_x + ($columns - 1) * $column_pitch + $macro_width}]
set array_top [expr {$first_y + ($rows - 1) * $row_pitch + $macro_height}]
if {$array_right > $core_right || $array_top > $core_top} {
  utl::error FLW 903 "macro array reaches $array_right x $array_top, past the core"
}
puts "sample_mem_macros: $rows rows of $columns, pitch $column_pitch x $row_pitch um"
puts "sample_mem_macros: array to $array_right x $array_top um, core to $core_right x $core_top um"

# Place each macro with its pins on the left, facing its own channel
foreach entry $macros {
  lassign $entry bank inst
  set column [expr {$bank % $columns}]
  set row_index [expr {$bank / $columns}]
  set x [expr {$first_x + $column * $column_pitch}]
  set y [expr {$first_y + $row_index * $row_pitch}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
}
