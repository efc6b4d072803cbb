# Routed unit report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Use extracted parasitics where the flow wrote them
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
  puts "mld: parasitics from $spef"
} else {
  estimate_parasitics -global_routing
  puts "mld: parasitics estimated from global routing"
}

# Count logic cells, macros and area
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$master getName]
  if { [regexp {^(FILLER|DECAP|TAPCELL)} $name] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]] }]
}

# Find signal nets left without wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

puts "mld: cells $cells"
puts "mld: macros $macros"
puts "mld: area_um2 [format %.1f $area]"
puts "mld: unrouted_nets $unrouted"

# Report setup and hold at both corners
foreach corner {WC BC} {
  set setup_wns [sta::worst_slack -corner $corner -max]
  set setup_tns [sta::total_negative_slack -corner $corner -max]
  set hold_wns [sta::worst_slack -corner $corner -min]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  puts [format "mld: %s setup_wns %.1f setup_tns %.1f hold_wns %.1f hold_tns %.1f" \
    $corner $setup_wns $setup_tns $hold_wns $hold_tns]
}

# Keep the worst paths for review
report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/mld_setup_wc.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format full_clock_expanded \
  > $::env(REPORTS_DIR)/mld_hold_bc.rpt
report_check_types -max_slew -max_capacitance -violators > $::env(REPORTS_DIR)/mld_erc.rpt
puts "mld: report done"
