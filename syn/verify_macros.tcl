# Macro columns of nd_verify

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

# Stack the macros in as few columns as fit the core height, the outer two on the left and
# right edges and any others evenly spaced between them
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set pitch [snap_up [expr {$height + $gap}] $row_height]
set fit [expr {int(floor(($core_top - $core_y - 2 * $halo - $height) / $pitch + 1e-6)) + 1}]
if {$fit < 1} {
  utl::error FLW 913 "macros of $height um do not fit a core of [expr {$core_top - $core_y}] um"
}
set columns [expr {max(2, ($count + $fit - 1) / $fit)}]
set per_column [expr {($count + $columns - 1) / $columns}]
set stack [expr {($per_column - 1) * $pitch + $height}]
set first_y [expr {$core_y + [snap_up [expr {($core_top - $core_y - $stack) / 2}] $row_height]}]
set left_x [expr {$core_x + [snap_up $halo $site_width]}]
set right_x [expr {$core_x + floor(($core_right - $core_x - $halo - $width) / $site_width) \
    * $site_width}]
set column_pitch [expr {($right_x - $left_x) / ($columns - 1)}]

# Check that the columns fit in the core with a halo all round and room for cells between them
if {$first_y - $core_y < $halo || $first_y + $stack > $core_top - $halo} {
  utl::error FLW 913 "$per_column macros of $height um do not fit a core of\
      [expr {$core_top - $core_y}] um"
}
if {$column_pitch - $width < 20.0} {
  utl::error FLW 914 "no room for cells between the macro columns"
}
puts "verify_macros: $count macros in $columns columns of up to $per_column, pitch $pitch um"
puts "verify_macros: columns from $left_x to $right_x um, from $first_y to\
    [expr {$first_y + $stack}] um"

# Face the pins of every column but the left one toward the left, where its cells are. The
# pins are on the left edge of the master, so the left column is mirrored to face right.
set index 0
foreach name $macros {
  set column [expr {$index / $per_column}]
  set y [expr {$first_y + ($index % $per_column) * $pitch}]
  if {$column == 0} {
    place_macro -macro_name $name -location [list $left_x $y] -orientation MY
  } else {
    set x [expr {$left_x + floor($column * $column_pitch / $site_width) * $site_width}]
    if {$column == $columns - 1} {
      set x $right_x
    }
    place_macro -macro_name $name -location [list $x $y] -orientation R0
  }
  incr index
}
