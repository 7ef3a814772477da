# Hold repair after the clock tree, without the default cap on buffers
#
# Every output port must hold for 104 ps after the edge at the fast corner, so
# a unit with a wide registered output needs more hold buffers than the fifth
# of its cell count that the default repair allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
