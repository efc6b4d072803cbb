# Bank array of the mld_spm shell

# Find the banks by their index
set block [ord::get_db_block]
set banks {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] getName] == "mld_spm_bank" } {
    if { ![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> index] } {
      error "bank instance [$inst getName] has no index"
    }
    lappend banks [list $index $inst]
  }
}
set count [llength $banks]
if { $count == 0 } {
  error "no mld_spm_bank instance"
}
set columns [expr {int(ceil(sqrt($count)))}]
set rows [expr {int(ceil(double($count) / $columns))}]

# Spread the array evenly over the core, leaving channels for the shell logic
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_w [ord::dbu_to_microns [$core dx]]
set core_h [ord::dbu_to_microns [$core dy]]
set master [[lindex $banks 0 1] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]
set gap_x [expr {($core_w - $columns * $width) / ($columns + 1)}]
set gap_y [expr {($core_h - $rows * $height) / ($rows + 1)}]
if { $gap_x < 10 || $gap_y < 10 } {
  error "bank array of $columns by $rows leaves channels of $gap_x by $gap_y um"
}
puts "mld: $count banks in $columns columns and $rows rows, channels [format %.1f $gap_x] by [format %.1f $gap_y] um"

# Place every bank on the site and track grid, and fix it so that the macro placer skips it
# The origin is snapped to 0.432 um in x (sites of 0.054 um, M4 and M5 tracks of 0.048 um) and to 2.16 um in y
# (rows of 0.27 um), so that the bank pins stay on the tracks of the shell.
foreach entry [lsort -integer -index 0 $banks] {
  lassign $entry index inst
  set column [expr {$index % $columns}]
  set row [expr {$index / $columns}]
  set x [expr {$core_x + $gap_x + $column * ($width + $gap_x)}]
  set y [expr {$core_y + $gap_y + $row * ($height + $gap_y)}]
  set x [expr {round($x / 0.432) * 0.432}]
  set y [expr {round($y / 2.16) * 2.16}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus FIRM
}
