# Joined timing of mld_top

# Load the libraries and the netlists
foreach lib $libs {
  read_liberty $lib
}
foreach netlist $netlists {
  read_verilog $netlist
}
link_design mld_top
puts "section: design"
puts "instances [llength [get_cells -hierarchical *]]"

# Apply the unit port budgets at the ports of mld_top only
# Hide the ideal reset port from the constraint file, whose driving cell would
# otherwise take precedence over the transition set below.
rename all_inputs sta_all_inputs
proc all_inputs { args } {
  set ports {}
  foreach port [sta_all_inputs {*}$args] {
    if { [get_full_name $port] ne "rst_n_tree" } {
      lappend ports $port
    }
  }
  return $ports
}
source syn/pnr/constraint.sdc
rename all_inputs {}
rename sta_all_inputs all_inputs

# Treat the top reset as asynchronous, as the synchronizer takes it
set_false_path -from [get_ports rst_n]

# Take the clock-to-output of the synchronizer into the load of one unit input
set_output_delay 0 -clock clk [get_ports rst_n_sync_out]
foreach delay {max min} {
  set sync_end [lindex [find_timing_paths -to [get_ports rst_n_sync_out] -path_delay $delay] 0]
  if { $sync_end eq "" } {
    puts "error: no path from the reset synchronizer to rst_n_sync_out"
    exit 1
  }
  set sync_arrival($delay) [get_property [lindex [get_property $sync_end points] end] arrival]
}
puts "section: reset_synchronizer"
report_checks -to [get_ports rst_n_sync_out] -path_delay max -format full -digits 1
puts [format "sync_clock_to_output_ps %.1f min %.1f" $sync_arrival(max) $sync_arrival(min)]

# Drive every unit reset from an ideal net with that arrival and a buffered slew
set_input_delay -max $sync_arrival(max) -clock clk [get_ports rst_n_tree]
set_input_delay -min $sync_arrival(min) -clock clk [get_ports rst_n_tree]
set_input_transition $reset_slew [get_ports rst_n_tree]
set_false_path -to [get_ports rst_n_sync_out]

# Name the unit of a pin, port or instance
proc unit_of { name } {
  if { [regexp {^u_([a-z]+)/} $name -> unit] } {
    return $unit
  }
  return top
}

puts "section: worst_slack"
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
puts "section: tns"
report_tns -digits 1
puts "section: worst_endpoints"
report_checks -path_delay max -path_group clk -group_path_count 20 -endpoint_path_count 1 -format end -digits 1

# Sort the startpoints by unit: register and macro clock pins, and the top inputs
# The macros have timing checks on their clock pin, so all_registers returns them too
set starts(port) {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if { $name ne "rst_n" && $name ne "rst_n_tree" } {
    lappend starts(port) $port
  }
}
foreach pin [all_registers -clock_pins] {
  lappend starts([unit_of [get_full_name $pin]]) $pin
}
puts "section: startpoints"
foreach unit [lsort [array names starts]] {
  puts "startpoints $unit [llength $starts($unit)]"
}

# Find the worst path from each unit to every other unit, and round trips that leave a unit and come back
proc route_of { path_end } {
  set route {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      set unit port
    } else {
      set unit [unit_of [get_full_name $pin]]
    }
    if { [lindex $route end] ne $unit } {
      lappend route $unit
    }
  }
  return [join $route ">"]
}

# Keep the figures of each path at once, as the next search frees its path ends
puts "section: unit_pairs"
set pair_names {}
foreach from [lsort [array names starts]] {
  if { $from eq "top" } {
    continue
  }
  set start_time [clock seconds]
  set through {}
  if { $from ne "port" } {
    set through [list -through [get_pins u_${from}/* -filter "direction == output"]]
  }
  set ends [find_timing_paths -from $starts($from) {*}$through -path_delay max -path_group clk \
            -group_path_count 100000000 -endpoint_path_count 1 -sort_by_slack]
  set count 0
  foreach path_end $ends {
    set endpoint [get_property $path_end endpoint]
    if { [get_property $endpoint is_port] } {
      set to port
    } else {
      set to [unit_of [get_full_name $endpoint]]
    }
    incr count
    set key "$from $to"
    if { ![info exists slack($key)] } {
      set slack($key) [get_property $path_end slack]
      set route($key) [route_of $path_end]
      set startpoint($key) [get_full_name [get_property $path_end startpoint]]
      set endpoint_name($key) [get_full_name $endpoint]
      set endpoints($key) 0
      lappend pair_names $key
    }
    incr endpoints($key)
  }
  puts "searched $from: $count endpoints in [expr {[clock seconds] - $start_time}] s"
}

foreach key $pair_names {
  lassign $key from to
  puts [format "pair %s %s wns_ps %.1f endpoints %d route %s start %s end %s" $from $to $slack($key) \
        $endpoints($key) $route($key) $startpoint($key) $endpoint_name($key)]
}

# Show the worst path between units in full, and every pair within the margin of it
puts "section: worst_pair_paths"
set sorted {}
foreach key $pair_names {
  lappend sorted [list $slack($key) $key]
}
set sorted [lsort -real -index 0 $sorted]
set shown 0
foreach item $sorted {
  lassign $item pair_slack key
  if { $shown > 0 && $pair_slack > $full_path_margin } {
    break
  }
  lassign $key from to
  set through {}
  if { $from ne "port" } {
    set through [list -through [get_pins u_${from}/* -filter "direction == output"]]
  }
  set from_object [get_pins -quiet $startpoint($key)]
  if { [llength $from_object] == 0 } {
    set from_object [get_ports $startpoint($key)]
  }
  set to_object [get_pins -quiet $endpoint_name($key)]
  if { [llength $to_object] == 0 } {
    set to_object [get_ports $endpoint_name($key)]
  }
  puts "path $key"
  report_checks -from $from_object {*}$through -to $to_object -path_delay max -format full -digits 1
  incr shown
}

# Check the reset tree against every asynchronous reset pin
puts "section: reset_tree"
report_checks -path_delay max -path_group asynchronous -format full -digits 1
report_checks -path_delay min -path_group asynchronous -format full -digits 1
foreach {check delay} {recovery max removal min} {
  set ends [find_timing_paths -path_delay $delay -path_group asynchronous -group_path_count 100000000 \
            -endpoint_path_count 1 -sort_by_slack]
  if { [llength $ends] == 0 } {
    puts "error: no $check check found"
    exit 1
  }
  set from_tree 0
  foreach path_end $ends {
    if { [get_full_name [get_property $path_end startpoint]] eq "rst_n_tree" } {
      incr from_tree
    }
  }
  set first [lindex $ends 0]
  puts [format "%s_wns_ps %.1f checks %d from_rst_n_tree %d start %s end %s" $check [get_property $first slack] \
        [llength $ends] $from_tree [get_full_name [get_property $first startpoint]] \
        [get_full_name [get_property $first endpoint]]]
}
puts "section: end"
exit
