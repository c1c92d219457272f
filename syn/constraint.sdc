# =============================================================================
# constraint.sdc : clock and port delays at 533 MHz
# =============================================================================

# Units are picoseconds on ASAP7
set clk_period 1876
set in_max     [expr {0.30 * $clk_period}]
set in_min     20
set out_max    [expr {0.30 * $clk_period}]
set out_min    20
set rst_tree   [expr {0.25 * $clk_period}]
set rst_max    [expr {$in_max + $rst_tree}]

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port delays, reset included. The same rules serve gv_top and every unit laid
# out on its own.
set_input_delay  -clock core_clock -max $in_max  [all_inputs -no_clocks]
set_input_delay  -clock core_clock -min $in_min  [all_inputs -no_clocks]
set_output_delay -clock core_clock -max $out_max [all_outputs]
set_output_delay -clock core_clock -min $out_min [all_outputs]

# The reset port feeds every unit directly, so the block's reset tree lies
# between the port and each unit pin. A unit laid out on its own sees reset at
# the port delay plus the tree budget. Before placement gv_top has no wire on
# the net and no tree above the units' own buffers, and the same budget stands
# in for that tree.
set_input_delay  -clock core_clock -max $rst_max [get_ports -quiet i_rst_n]
