# =============================================================================
# elab.ys : elaboration checks on the flattened design
# =============================================================================

# The caller reads the design and sets the top level first
proc
flatten

# Latches left by processes
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets
check -assert

# No combinational path from an event or lane input to an output port
# (interface section 14.1). The cone stops at flip-flops only, so it also
# crosses the RAM cells and over-approximates.
select -set evt_in i:i_evt_marker i:i_evt_tag i:i_lane_data i:i_lane_valid i:i_lane_start
select -set evt_cone @evt_in %co*:-$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$aldff,$dffsr
select -assert-none @evt_cone o:* %i
