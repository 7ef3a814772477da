# One clock at 480 MHz for every unit, times in picoseconds
set clock_period 2083

# The chip's clock tree reaches the registers of every unit this long after the
# edge, and port delays count from that moment, so two neighbouring units agree
# on when a port may change. The chip's tree balances each unit as one sink, by
# the middle of the unit's own tree, as a top-level tree does with the insertion
# delay of a block. The branch to a unit's clock pin is then this figure less
# that middle, and clock_branch.tcl gives it to i_clk once the unit's tree is
# built. A unit's tree must therefore have its middle at or below this figure at
# the slow corner, and reach every register within the setup uncertainty of it.
# One figure serves both corners because every tree, the chip's included,
# shrinks alike at the fast one.
set clock_latency 450

# A net between two units gives the driver 30 % of the period from its clock to its
# output, and the receiver the other 70 % from its input to its register. An input
# therefore arrives 30 % of the period after the clock, and an output must leave
# within 30 %, so the external receiver keeps its 70 %. Every path from a register of
# one unit to a register of another then fits in one period, less the setup
# uncertainty.
set input_max  [expr {0.30 * $clock_period}]
set output_max [expr {0.70 * $clock_period}]

# Fastest clock-to-output of the PDK's flip-flops at the fast corner. A unit
# output is launched by a register, so it changes no earlier than this after the
# clock, and the receiver holds its own inputs against that.
set clock_to_output_fast 25
set input_min $clock_to_output_fast
set output_min 0

# Setup uncertainty covers jitter and the skew between two units' registers.
# Hold sees no jitter, only the skew at the fast corner.
set setup_uncertainty 50
set hold_uncertainty 15

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# A virtual clock stands for the registers of the neighbouring units
create_clock -name port_clk -period $clock_period
set_clock_latency -source $clock_latency [get_clocks port_clk]

set timing_clocks [get_clocks {i_clk port_clk}]
set_clock_uncertainty -setup $setup_uncertainty $timing_clocks
set_clock_uncertainty -hold $hold_uncertainty $timing_clocks

# Before the tree is built the unit's registers see the stated latency. After it,
# the flow propagates the clock, and the chip branch and the tree's own delays
# replace this figure.
set_clock_latency $clock_latency [get_clocks i_clk]

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

set_input_delay -max $input_max -clock port_clk $inputs
set_input_delay -min $input_min -clock port_clk $inputs
set_output_delay -max $output_max -clock port_clk $outputs

# Outputs need no hold budget beyond a register's own clock-to-output, so the
# minimum counts from the unit's clock pin. It is added to the maximum on
# port_clk, because an output delay on another clock without -add_delay
# replaces it and leaves every output untimed for setup.
set_output_delay -min $output_min -clock i_clk -add_delay $outputs

# A path from an input straight to an output has no budget left under these
# figures, so it shows as a setup failure. Such a boundary must be registered.

# A valid or ready that reset holds low is gated by i_rst_n on its way out.
# Reset is held for many cycles and every neighbour shares it, so that path is
# given two cycles and its output is low from the second edge of a reset on.
set_multicycle_path -setup 2 -from [get_ports i_rst_n] -to $outputs
set_multicycle_path -hold 1 -from [get_ports i_rst_n] -to $outputs

# The reset net is buffered only during placement, so before then we time the
# data pins alone.
if {[info exists ::env(SDC_PRE_PLACEMENT)] && $::env(SDC_PRE_PLACEMENT)} {
  set_false_path -from [get_ports i_rst_n]
}
