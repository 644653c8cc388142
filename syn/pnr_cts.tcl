# The resizer stops hold repair at a buffer count of 20 % of the instances, and ORFS has no
# variable for it. A unit whose input ports drive macro pins needs more, because those pins
# see the whole clock tree latency and the ports see none, so the budget is raised here.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(FSL_HOLD_BUFFER_PERCENT)
}
