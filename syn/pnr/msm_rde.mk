# After detailed route this unit's registers saw the clock earlier than the
# estimate that the hold repair works from, and a 15 ps margin left its
# read addresses 8 ps short at BC. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 50
