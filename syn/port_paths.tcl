# Paths from an input port straight to an output port, at every corner
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set scenes {}
foreach scene [sta::scenes] {
  lappend scenes [get_name $scene]
}

# Inputs seen from the outputs
set input_names [dict create]
foreach port $inputs {
  dict set input_names [get_full_name $port] 1
}
set feeding {}
foreach object [get_fanin -to $outputs -startpoints_only] {
  set name [get_full_name $object]
  if {[dict exists $input_names $name]} {
    lappend feeding $name
  }
}

# Outputs that each of them reaches
set output_names [dict create]
foreach port $outputs {
  dict set output_names [get_full_name $port] 1
}
set pairs {}
foreach input [lsort -unique -dictionary $feeding] {
  set reached {}
  foreach object [get_fanout -from [get_ports $input] -endpoints_only] {
    set name [get_full_name $object]
    if {[dict exists $output_names $name]} {
      lappend reached $name
    }
  }
  foreach output [lsort -unique -dictionary $reached] {
    lappend pairs [list $input $output]
  }
}

# Each pair timed alone, so every one gets its own figure
set report [open $::env(REPORTS_DIR)/6_port_paths.rpt w]
puts $report "port paths [llength $pairs] scenes $scenes"
foreach pair $pairs {
  lassign $pair input output
  foreach scene $scenes {
    foreach delay {max min} {
      set ends [find_timing_paths -from [get_ports $input] -to [get_ports $output] \
        -path_delay $delay -scenes $scene -group_path_count 1 -endpoint_path_count 1]

      # The layout report fails an untimed pair
      if {[llength $ends] == 0} {
        puts $report "path $input $output $scene $delay untimed"
        continue
      }
      set end [lindex $ends 0]
      puts $report [format "path %s %s %s %s slack %.1f arrival %.1f required %.1f" \
        $input $output $scene $delay [get_property $end slack] \
        [get_property $end arrival] [get_property $end required]]
    }
  }
}
puts $report "end of port paths"
close $report
puts "Port paths: [llength $pairs] from input to output, in 6_port_paths.rpt"
