# Second hold repair after the clock tree, with room for the port paths of a unit on its own

# Every input of a unit has a minimum delay of 20 ps from the ideal edge, while its registers sit
# behind the tree, so the scheduler needs far more hold buffers than the flow's cap of 20 percent
# of its cells. The hold buffers (HB*) are kept from the platform's cell choice by its xp pattern,
# and we allow them here because each one gives several times the delay of the smallest buffer.
unset_dont_use {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
set_dont_use $::env(DONT_USE_CELLS)

detailed_placement
check_placement -verbose
