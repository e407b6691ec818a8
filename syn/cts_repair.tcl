# Timing repair after clock-tree synthesis (POST_CTS_TCL)
#
# The flow's own repair after CTS stops with RSZ-0060 once it has added
# buffers for 20 % of the instances. Units whose input ports fan out to
# hundreds of flops need more than that to meet hold against the minimum
# input delay of zero, so this runs the same repair with a larger buffer
# budget, then legalizes the placement as the flow does.
repair_timing_helper -max_buffer_percent $::env(MTOE_HOLD_BUFFER_PERCENT)
detailed_placement
check_placement -verbose
