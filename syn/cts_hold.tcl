# HOLD REPAIR AFTER THE CLOCK TREE
# The delay lines of the datapath hold registers back to back, and the flow's
# hold repair stops once it has added buffers for a fifth of the cells. This
# second pass may add up to 60 % and aims at the flow's hold margin.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement -verbose
