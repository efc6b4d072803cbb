# Hold after clock tree synthesis

source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_1_cts.odb $::env(MLD_SDC_NAME)
set_propagated_clock [all_clocks]
estimate_parasitics -placement

foreach corner {WC BC} {
  set hold_wns [sta::worst_slack -corner $corner -min]
  set hold_tns [sta::total_negative_slack -corner $corner -min]
  puts [format "mld: %s hold_wns %.1f hold_tns %.1f" $corner $hold_wns $hold_tns]
}
puts "mld: hold_endpoints [sta::endpoint_violation_count min]"
report_clock_latency
puts "mld: report done"
