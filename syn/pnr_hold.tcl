# Hold repair after the clock tree

# Finish hold repair without the flow's cap on buffers. Every input port has
# a minimum delay of 20 ps against a clock tree of about 100 ps, so a unit
# with wide inputs into registers or RAM macros needs more hold buffers than
# the cap allows.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
