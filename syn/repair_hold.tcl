# Hold repair after the clock tree

# Finish the hold repair with a larger buffer budget. The 50 ps hold uncertainty
# leaves most enabled registers, whose own output feeds back through one mux,
# short by some 20 ps at the fast corner, which needs more hold buffers than the
# flow's default budget of a fifth of the cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
