# After detailed route this unit's registers see the clock earlier than the
# estimate that the hold repair works from. A 15 ps margin left its outputs
# 20 ps short at BC, and 50 ps left an AR address output 0.9 ps short, so the
# margin is 80 ps. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 80
