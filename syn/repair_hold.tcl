# Hold repair past the flow's buffer cap

# The hold uncertainty of both clocks outweighs the short register-to-register
# paths at the fast corner, so most of them take hold buffers. The flow's own
# repair stops at a fifth of the cell count, so repeat it here without that cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
