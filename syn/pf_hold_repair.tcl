# HOLD REPAIR
# The clock reaches the registers and macros of these pieces well over the
# hold budget after the edge, so nearly every input needs a chain of hold
# buffers. The flow's own repair stops at a fifth of the instances, so repair
# hold again without that cap, up to the utilization that still routes.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 100 -max_utilization 45 -verbose

# LEGALIZE
detailed_placement
check_placement -verbose
