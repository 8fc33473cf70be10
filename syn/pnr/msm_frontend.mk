# After detailed route this unit's registers see the clock earlier than the
# estimate that the hold repair works from, and its outputs came out short of
# hold at BC with every margin tried: 20 ps short at 15 ps, 0.9 ps at 50 ps,
# 2.2 ps at 80 ps and 6.4 ps at 110 ps. 80 ps gives the best setup and hold
# together. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 80
