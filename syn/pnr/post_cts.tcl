# Hold repair after the clock tree

# Repair hold again without the default cap on buffers, because units whose
# inputs feed many registers behind the tree need more than a fifth of their
# cell count in hold buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
