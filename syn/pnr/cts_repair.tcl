# =============================================================================
# cts_repair.tcl : timing repair after clock tree synthesis
# =============================================================================
# Sourced after the clock tree is built, in place of the flow's own repair.
# The buffer cap is raised from the resizer's default of 20 % of the
# instances, because a unit that captures wide input buses straight into
# flops needs a hold buffer chain on every bit.

repair_timing_helper -max_buffer_percent 50
detailed_placement
check_placement -verbose
