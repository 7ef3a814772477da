# Hold repair after the clock tree, without the default cap on buffers
#
# Every output port must hold for 104 ps after the clock reaches the unit's
# registers at the fast corner, so a unit with wide outputs needs several hold
# buffers on each bit. For tsh_tx, with 7,337 output bits against about 27,000
# cells, that is more than its own cell count, so the cap is four times it.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 400
detailed_placement
