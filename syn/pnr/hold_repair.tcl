# HOLD REPAIR
# A unit's inputs arrive 50 ps after the ideal edge while its own clock tree adds about
# 200 ps, so most input paths of the lane need hold buffers, more than the repair after the
# clock tree may insert by default (a fifth of the cells). The repair is run again here with
# a larger budget.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
