# Hold repair after the clock tree, without the default cap on buffers
#
# Every output port must hold for 104 ps after the clock reaches the unit's
# registers at the fast corner, so a unit with wide outputs needs several hold
# buffers on each bit. For tsh_tx, with 7,337 output bits against about 28,000
# cells, that can be more than its own cell count, which is the most that one
# repair may add, so we repeat the repair while hold still fails.
for {set pass 0} {$pass < 3} {incr pass} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
  if {[worst_slack -min] >= 0} {
    break
  }
}
detailed_placement
