# =============================================================================
# sta.tcl : slow-corner timing of a synthesized netlist
# =============================================================================

# Inputs from the caller
set libs    $::env(GV_LIBS)
set netlist $::env(GV_NETLIST)
set sdc     $::env(GV_SDC)
set out     $::env(GV_REPORTS)

# Design
foreach lib $libs {
  read_liberty $lib
}
read_verilog $netlist
link_design gv_top
read_sdc $sdc

# Reset is one unbuffered net from its port until placement builds its tree, so
# its paths into registers are left out here and timed after placement. The
# reset paths to output ports stay in, because they have no register.
set_false_path -from [get_ports i_rst_n] -to [all_registers -data_pins]

# Constraint check
check_setup -verbose > $out/check.rpt

# Summary, in the liberty time unit
sta::redirect_file_begin $out/summary.rpt
report_worst_slack -max -digits 1
report_tns -max -digits 1
report_worst_slack -min -digits 1
report_tns -min -digits 1
puts "failing endpoints max [sta::endpoint_violation_count max]"
puts "failing endpoints min [sta::endpoint_violation_count min]"
sta::redirect_file_end

# Worst paths
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/setup.rpt
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $out/hold.rpt
report_checks -path_delay max -from [get_ports i_rst_n] -to [all_outputs] \
  -group_path_count 5 -digits 1 > $out/reset_out.rpt
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout capacitance slew} \
  -digits 1 > $out/reg_to_reg.rpt

# Endpoints below the margin, worst path each, for the count per unit
set margin 400
sta::redirect_file_begin $out/near.rpt
puts "endpoints with slack below $margin, worst path each"
report_checks -path_delay max -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max $margin -format summary -digits 1
sta::redirect_file_end
