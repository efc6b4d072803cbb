# Shell grid check of the routed blocks

# Load the shell after its power grid
read_db $::env(MLD_PDN_DB)
set block [ord::get_db_block]
set blocks {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] && [string match "mld_*" [[$inst getMaster] getName]] } {
    lappend blocks $inst
  }
}
if { [llength $blocks] == 0 } {
  puts "mld: no block in the shell"
  exit 1
}

# Count the M5 to M6 vias of each supply net over every block, where the shell straps meet the block pins
set failed 0
foreach net_name {VDD VSS} {
  set net [$block findNet $net_name]
  foreach inst $blocks {
    set count([$inst getName]) 0
  }
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if { ![$box isVia] } {
        continue
      }
      set via [$box getTechVia]
      if { $via == "NULL" } {
        set via [$box getBlockVia]
      }
      if { [[$via getBottomLayer] getName] != "M5" || [[$via getTopLayer] getName] != "M6" } {
        continue
      }
      set x [expr {([$box xMin] + [$box xMax]) / 2}]
      set y [expr {([$box yMin] + [$box yMax]) / 2}]
      foreach inst $blocks {
        set box_of_inst [$inst getBBox]
        if { $x >= [$box_of_inst xMin] && $x <= [$box_of_inst xMax] && $y >= [$box_of_inst yMin] && $y <= [$box_of_inst yMax] } {
          incr count([$inst getName])
        }
      }
    }
  }

  # Report the fewest vias of each block master
  foreach inst $blocks {
    set master [[$inst getMaster] getName]
    set vias $count([$inst getName])
    if { ![info exists fewest($master)] || $vias < $fewest($master) } {
      set fewest($master) $vias
    }
    if { $vias == 0 } {
      puts "mld: $net_name does not reach [$inst getName]"
      set failed 1
    }
  }
  foreach master [lsort [array names fewest]] {
    puts "mld: $net_name reaches every $master with at least $fewest($master) vias"
  }
  array unset fewest
}
exit $failed
