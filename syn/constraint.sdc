# =============================================================================
# constraint.sdc : clock and port delays at 533 MHz
# =============================================================================

# Units are picoseconds on ASAP7
set clk_period 1876
set in_max     [expr {0.30 * $clk_period}]
set in_min     20
set out_max    [expr {0.30 * $clk_period}]
set out_min    20

create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Port delays, reset included. The same rules serve gv_top and every unit laid
# out on its own.
set_input_delay  -clock core_clock -max $in_max  [all_inputs -no_clocks]
set_input_delay  -clock core_clock -min $in_min  [all_inputs -no_clocks]
set_output_delay -clock core_clock -max $out_max [all_outputs]
set_output_delay -clock core_clock -min $out_min [all_outputs]
