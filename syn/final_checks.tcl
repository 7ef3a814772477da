# Checks after the final report: port paths, and the clock at every sink
source [file join [file dirname [info script]] port_paths.tcl]

# The clock at every register and macro clock pin of the unit, branch
# included, at the slow corner, where the tree is deepest
with_output_to_variable latency_report { report_clock_latency -clocks i_clk -scenes WC }
set report [open $::env(REPORTS_DIR)/6_clock_latency.rpt w]
puts $report $latency_report
close $report
