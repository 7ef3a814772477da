# One clock at 480 MHz, times in picoseconds
set clock_period 2083
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.05 * $clock_period}]

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Ports count from a virtual copy of i_clk, since neighbours launch after the tree, not at the ideal edge
create_clock -name port_clk -period $clock_period

# The virtual clock captures the outputs and needs the same uncertainty
set_clock_uncertainty 50 [get_clocks {i_clk port_clk}]

# Layout gives port_clk the latency of the unit's own tree at every step
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_max -clock port_clk $inputs
set_input_delay -min $input_min -clock port_clk $inputs
set_output_delay -max $output_max -clock port_clk [all_outputs]
set_output_delay -min $output_min -clock port_clk [all_outputs]

# The reset net is buffered only during placement, so before then we time the
# data pins alone.
if {[info exists ::env(SDC_PRE_PLACEMENT)] && $::env(SDC_PRE_PLACEMENT)} {
  set_false_path -from [get_ports i_rst_n]
}
