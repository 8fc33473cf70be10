# The reducer's clock tree is the deepest of the units, and after detailed
# route its registers saw the clock up to 30 ps earlier than the estimate that
# the hold repair works from, so a 15 ps margin left its outputs 21 ps short
# at BC. The margin acts from the clock tree on.
export HOLD_SLACK_MARGIN = 50
