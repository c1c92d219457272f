# =============================================================================
# cts_repair.tcl : port budget and timing repair after clock tree synthesis
# =============================================================================

# Once the clock tree exists, the port delays count from the clock at this
# unit's own flops (syn/io_budget.tcl), as they will in the block.
source [file join [file dirname [info script]] io_budget.tcl]
set_propagated_clock [all_clocks]
gv_io_budget

# The flow's own repair stops at 20 % added buffers. A unit whose inputs go
# straight into flops can need more than that to meet hold against the 20 ps
# minimum input delay, so the repair runs here with no such cap.
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
