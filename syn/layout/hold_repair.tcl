# HOLD REPAIR
# Where inputs go straight to macro pins, nearly every input bit needs hold
# buffers, more than the flow's own repair may add (a fifth of the cells).
# The rest are repaired here without that limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
