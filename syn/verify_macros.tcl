# Edge macro columns of nd_verify

# Spacing in microns
set halo 2.0
set gap 1.08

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

# Collect the macros by name, all of one master
set macros [lsort [lmap inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  $inst getName
}]]
set count [llength $macros]
if {$count == 0} {
  utl::error FLW 911 "no macros to place"
}
set master [[$block findInst [lindex $macros 0]] getMaster]
foreach name $macros {
  if {[[[$block findInst $name] getMaster] getName] ne [$master getName]} {
    utl::error FLW 912 "macro $name is not a [$master getName]"
  }
}

# Split the macros into a left and a right column
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set per_column [expr {($count + 1) / 2}]
set pitch [snap_up [expr {$height + $gap}] $row_height]
set stack [expr {($per_column - 1) * $pitch + $height}]
set first_y [expr {$core_y + [snap_up [expr {($core_top - $core_y - $stack) / 2}] $row_height]}]
set left_x [expr {$core_x + [snap_up $halo $site_width]}]
set right_x [expr {$core_x + floor(($core_right - $core_x - $halo - $width) / $site_width) \
    * $site_width}]

# Check that both columns fit in the core with a halo all round
if {$first_y - $core_y < $halo || $first_y + $stack > $core_top - $halo} {
  utl::error FLW 913 "$per_column macros of $height um do not fit a core of\
      [expr {$core_top - $core_y}] um"
}
if {$right_x - $left_x - $width < 20.0} {
  utl::error FLW 914 "no room for cells between the macro columns"
}
puts "verify_macros: $count macros in columns of $per_column, pitch $pitch um"
puts "verify_macros: columns at $left_x and $right_x um, from $first_y to\
    [expr {$first_y + $stack}] um"

# Face the pins of both columns toward the core. The pins are on the left edge of the
# master, so the left column is mirrored.
set index 0
foreach name $macros {
  set column [expr {$index / $per_column}]
  set y [expr {$first_y + ($index % $per_column) * $pitch}]
  if {$column == 0} {
    place_macro -macro_name $name -location [list $left_x $y] -orientation MY
  } else {
    place_macro -macro_name $name -location [list $right_x $y] -orientation R0
  }
  incr index
}
