# One clock at 480 MHz, times in picoseconds
set clock_period 2083
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks i_clk]

# The clock feeds of submodules cut out for layout carry no data
set clock_feeds [get_ports -quiet *__i_clk]
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [delete_from_list [all_outputs] $clock_feeds]

# Port delays count from the clock at one of our registers, since neighbours launch after the tree
set port_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
set_input_delay -max $input_max -clock i_clk -reference_pin $port_reference $inputs
set_input_delay -min $input_min -clock i_clk -reference_pin $port_reference $inputs
set_output_delay -max $output_max -clock i_clk -reference_pin $port_reference $outputs
set_output_delay -min $output_min -clock i_clk -reference_pin $port_reference $outputs

# The reset net is buffered only during placement, so before then we time the
# data pins alone.
if {[info exists ::env(SDC_PRE_PLACEMENT)] && $::env(SDC_PRE_PLACEMENT)} {
  set_false_path -from [get_ports i_rst_n]
}
