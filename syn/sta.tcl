# =============================================================================
# sta.tcl : two-corner timing of a netlist
# =============================================================================

# Inputs from the caller. GV_SPEF is given after route and left empty before
# placement.
set libs_wc $::env(GV_LIBS_WC)
set libs_bc $::env(GV_LIBS_BC)
set top     $::env(GV_TOP)
set netlist $::env(GV_NETLIST)
set sdc     $::env(GV_SDC)
set out     $::env(GV_REPORTS)
set spef    [expr {[info exists ::env(GV_SPEF)] ? $::env(GV_SPEF) : ""}]

# =============================================================================
# Design and corners
# =============================================================================

define_corners WC BC
foreach lib $libs_wc {
  read_liberty -corner WC $lib
}
foreach lib $libs_bc {
  read_liberty -corner BC $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

if {$spef eq ""} {
  # Reset is one unbuffered net from its port until placement builds its tree,
  # so its paths into registers are left out here and timed after placement.
  # The reset paths to output ports stay in, because they have no register.
  set reset [get_ports -quiet i_rst_n]
  if {[llength $reset] > 0} {
    set_false_path -from $reset -to [all_registers -data_pins]
  }
} else {
  read_spef $spef
  set_propagated_clock [all_clocks]
}

# Constraint check
check_setup -verbose > $out/check.rpt

# =============================================================================
# Summary
# =============================================================================

# One decimal, or the word that STA gives where no path is constrained
proc slack_text {value} {
  if {[string is double -strict $value]} {
    return [format %.1f $value]
  }
  return $value
}

# Setup and hold at both corners, in the liberty time unit
sta::redirect_file_begin $out/summary.rpt
foreach corner {WC BC} {
  foreach check {max min} {
    puts "worst slack $check $corner [slack_text [sta::worst_slack -$check -corner $corner]]"
    puts "tns $check $corner [slack_text [sta::total_negative_slack -$check -corner $corner]]"
  }
}
puts "failing endpoints max [sta::endpoint_violation_count max]"
puts "failing endpoints min [sta::endpoint_violation_count min]"
sta::redirect_file_end

# =============================================================================
# Worst paths
# =============================================================================

report_checks -path_delay max -scenes WC -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/setup.rpt
report_checks -path_delay min -scenes BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 > $out/hold.rpt
report_checks -path_delay max -scenes WC -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 > $out/reg_to_reg.rpt

# Endpoints below the margin at the slow corner, worst path each
set margin 400
sta::redirect_file_begin $out/near.rpt
puts "endpoints with slack below $margin, worst path each"
report_checks -path_delay max -scenes WC -group_path_count 1000000 -endpoint_path_count 1 \
  -slack_max $margin -format summary -digits 1
sta::redirect_file_end

# =============================================================================
# Port to port paths
# =============================================================================

# One line per input bus and output port joined by logic alone, with the
# worst path at the slow corner. Each bus is searched on its own, so every
# pair is listed and not only the worst one per output.
set buses [dict create]
foreach port [all_inputs -no_clocks] {
  dict lappend buses [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
}
set outputs [all_outputs]
set pairs   0
sta::redirect_file_begin $out/port_paths.rpt
puts "combinational port to port paths, start end slack"
dict for {bus ports} $buses {
  set paths [find_timing_paths -path_delay max -scenes WC -from $ports -to $outputs \
    -unconstrained -group_path_count 1000000 -endpoint_path_count 1]
  foreach path $paths {
    puts "[get_full_name [get_property $path startpoint]]\
      [get_full_name [get_property $path endpoint]] [slack_text [get_property $path slack]]"
    incr pairs
  }
}
puts "pairs $pairs"
sta::redirect_file_end
