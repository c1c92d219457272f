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
