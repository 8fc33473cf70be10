# hold repair at both corners once the tree is built; setup is left as placed
# (see config.mk), so paths that already miss setup take no hold buffers
set_propagated_clock [all_clocks]
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
