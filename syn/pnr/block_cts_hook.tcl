# Hold repair at both corners once the tree is built. The flow's own setup
# repair at this stage is skipped (see config.mk); in one of the two layout
# runs this hold repair went on to repair setup as well, as its log shows.
set_propagated_clock [all_clocks]
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
