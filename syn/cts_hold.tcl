# The platform's hold cells are on its do-not-use list, so hold is padded with BUFx2 and BUFx4
# at 11 to 18 ps each at BC. Some 35,000 register inputs miss the margin after clock tree
# synthesis, mostly on short register-to-register paths, and the default cap of 20 % of the
# instances stops the flow's own repair before them.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
