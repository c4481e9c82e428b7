# Hold repair after the clock tree stops at its default cap of 20% added
# buffers in every unit, with thousands of ends still under the margin, and
# left the large csw_private 9 ps short of hold at BC after routing. It is
# run again here with a higher cap, and the new buffers are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
