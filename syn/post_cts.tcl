# HOLD AFTER THE CLOCK TREE
# Ports that feed macros and registers directly can need more hold buffers
# than the flow's own repair adds (a fifth of the instances). Hold is repaired
# again here without that cap, and the new buffers are legalized.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
