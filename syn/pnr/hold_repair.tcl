# HOLD REPAIR
# An input that feeds a register directly meets the whole clock insertion
# delay, about 200 ps at WC, against its 100 ps minimum input delay. A block
# with thousands of such inputs needs more hold buffers than the default
# limit of the repair after the clock tree, so the hold pass is repeated here
# without that limit. It changes nothing where every hold check is met.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement
