# After detailed route the reducer's registers see the clock earlier than the
# estimate that the hold repair works from, by up to 64 ps on the current RTL.
# A 50 ps margin left its outputs 3.6 ps short of hold at BC, so the margin is
# 80 ps. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 80
