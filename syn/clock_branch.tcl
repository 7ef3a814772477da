# Chip branch of the clock
#
# The chip's tree balances every unit as one sink, by the middle of the unit's
# own tree, so that the registers of all units see the clock at the stated
# latency. The branch that reaches this unit's clock pin is then the stated
# latency less that middle, and we give it to i_clk as source latency. Port
# paths are timed from here on as they will be in the chip. A tree whose middle
# lies past the aim would need a negative branch, so it gets none, and the
# layout report holds its routed registers to the stated latency.
# The stated latency is the source latency of port_clk in the SDC that this
# stage read, because the flow gives a hook no path to the original
set sdc_file [open $::env(RESULTS_DIR)/3_place.sdc]
set pattern {^set_clock_latency -source (\S+) \[get_clocks \{?port_clk\}?\]}
if {![regexp -line $pattern [read $sdc_file] -> stated_latency]} {
  error "clock branch: no source latency of port_clk in 3_place.sdc"
}
close $sdc_file

# Without wire parasitics the tree reads some 150 ps short
estimate_parasitics -placement
with_output_to_variable latency_report { report_clock_latency -clocks i_clk -scenes WC }
if {![regexp {rise -> rise.*?\n\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\n} $latency_report -> tree_early tree_late]} {
  error "clock branch: no latency of i_clk at the slow corner"
}
# The routed trees come out some 3 to 40 ps shallower than this estimate, so
# we aim the estimate past the stated latency by the layout configuration's
# CLOCK_ROUTED_SHRINK. Aiming later costs hold buffers on the paths from
# inputs straight into registers.
if {![info exists ::env(CLOCK_ROUTED_SHRINK)]} {
  error "clock branch: CLOCK_ROUTED_SHRINK is not set"
}
set routed_shrink $::env(CLOCK_ROUTED_SHRINK)
set tree_middle [expr {($tree_early + $tree_late) / 2.0}]
set branch [expr {max(0.0, $stated_latency + $routed_shrink - $tree_middle)}]
set_clock_latency -source $branch [get_clocks i_clk]
puts [format "Clock branch: unit tree %.1f to %.1f ps at the slow corner, middle %.1f ps, branch %.1f ps" \
  $tree_early $tree_late $tree_middle $branch]
