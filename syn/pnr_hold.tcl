# Hold repair after the clock tree

# Finish hold repair without the flow's cap on buffers. Every input port has
# a minimum delay of 20 ps against a clock tree of about 100 ps, so a unit
# with wide inputs into registers or RAM macros needs more hold buffers than
# the cap allows. The repair aims at the same margin as the flow's own.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
