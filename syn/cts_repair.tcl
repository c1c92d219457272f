# =============================================================================
# cts_repair.tcl : timing repair after clock tree synthesis
# =============================================================================

# The flow's own repair stops at 20 % added buffers. A unit whose inputs go
# straight into flops needs more than that to meet hold against the 20 ps
# minimum input delay once its clock tree adds insertion delay, so the repair
# runs here with no such cap.
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
