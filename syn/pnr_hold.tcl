# HOLD REPAIR
# Input ports that drive macro pins directly (write data and addresses of the memories) need
# more hold buffers than the flow's repair allows, which stops at a share of the cell count.
# The repair is run again after the clock tree without that limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
