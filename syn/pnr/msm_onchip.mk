# After detailed route this unit's output registers see the clock earlier
# than the estimate that the hold repair works from, and a 15 ps margin left
# an output 8.9 ps short of hold at BC. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 50
