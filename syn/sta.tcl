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

if {$spef ne ""} {
  # After route the port delays count from the clock at the unit's own flops,
  # as in the layout flow after its clock tree (io_budget.tcl)
  read_spef $spef
  set_propagated_clock [all_clocks]
  source [file join [file dirname [info script]] io_budget.tcl]
  gv_io_budget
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

# Worst path from the select stage registers of a tree node (weights, keys
# and threshold) through its combine stage, wherever the node's hierarchy
# went in synthesis. No such register leaves the report without a path, which
# report.py reads as a failure.
set node_regs {}
foreach reg [all_registers -cells] {
  if {[regexp {u_node.*(weight_[ab]_r|key_[ab]_r|thr_r)} [get_full_name $reg]]} {
    lappend node_regs $reg
  }
}
if {[llength $node_regs] > 0} {
  report_checks -path_delay max -scenes WC -from $node_regs -group_path_count 1 \
    -endpoint_path_count 1 -fields {fanout capacitance slew} -digits 1 > $out/combine.rpt
} else {
  set file [open $out/combine.rpt w]
  puts $file "no select stage register of a tree node found"
  close $file
}

# Reset into the registers at both corners, from the arrival that the SDC
# gives with its reset tree budget
set reset [get_ports -quiet i_rst_n]
sta::redirect_file_begin $out/reset.rpt
puts "reset into registers, check corner slack endpoint"
set reset_loads {}
if {[llength $reset] > 0} {
  set reset_net [get_nets -quiet [get_full_name $reset]]
  if {[llength $reset_net] > 0} {
    set reset_loads [get_pins -quiet -of_objects $reset_net]
  }
}
if {[llength $reset] > 0 && [llength $reset_loads] == 0} {
  # A unit whose registers all go without reset leaves its port unconnected
  puts "reset drives nothing"
} elseif {[llength $reset] > 0} {
  foreach corner {WC BC} {
    foreach check {max min} {
      set paths [find_timing_paths -from $reset -to [all_registers -data_pins] \
        -path_delay $check -scenes $corner -group_path_count 1 -endpoint_path_count 1]
      if {[llength $paths] == 0} {
        puts "$check $corner none"
        continue
      }
      set path [lindex $paths 0]
      puts "$check $corner [slack_text [get_property $path slack]]\
        [get_full_name [get_property $path endpoint]]"
    }
  }
  puts ""
  report_checks -from $reset -to [all_registers -data_pins] -path_delay max -scenes WC \
    -fields {fanout capacitance slew} -digits 1
  report_checks -from $reset -to [all_registers -data_pins] -path_delay min -scenes BC -digits 1
} else {
  puts "no reset port"
}
sta::redirect_file_end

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

# =============================================================================
# Unit budgets
# =============================================================================

# Every make pnr unit is laid out with the input delay of the SDC on its
# inputs, so a path from one unit into another is covered by the two layouts
# only when it arrives at the receiving unit within that delay. The units of
# gv_top are given below as instance paths, one pattern per member instance.
# A wrapper unit of syn/ has several members, which share a group per index
# (the pair). The caller asks for this section with GV_UNIT_BUDGETS, in every
# synthesized build, because both builds have the same unit boundaries. The
# head and tail of a tree lane meet at registers inside the lane, so the lane
# stays one group.
set unit_members {
  gv_tree_lane         {{^g_lane\[(\d+)\]\.u_tree_lane$}}
  gv_lane_tables       {{^u_model_bank\.g_lane\[(\d+)\]\.u_tables$}}
  gv_pair_slice        {{^u_feat/g_pair\.u_pair\.g_pair\[(\d+)\]\.u_(?:entry|mass)$}}
  gv_score             {{^u_score$}}
  gv_menu_feat_cut     {{^u_menu\.u_feat_cut$}}
  gv_menu_score_trig   {{^u_menu\.u_(?:score_cut|trig)$}}
  gv_final             {{^u_final$}}
  gv_feat              {{^u_feat$}}
  gv_sort              {{^u_sort$}}
  gv_unpack            {{^u_unpack$}}
  gv_lane_rx           {{^u_link_align\.g_lane\[(\d+)\]\.u_lane$}}
  gv_link_events       {{^u_link_align\.u_events$}}
  gv_readout           {{^u_readout$}}
  gv_csr               {{^u_csr$}}
  gv_spy               {{^u_csr/g_spy\.u_spy$}}
  gv_model_bank_tables {{^u_model_bank\.g_bank\[(\d+)\]\.u_tables$}}
  gv_model_bank_window {{^u_model_bank\.u_window$}}
  gv_swap              {{^u_model_bank\.u_swap$}}
  gv_side_band         {{^u_side_band$}}
  gv_vertex_select     {{^g_vertex\.u_vertex\.u_select$}}
  gv_vertex_hist       {{^g_vertex\.u_vertex\.g_hist\[(\d+)\]\.u_hist$}}
  gv_vertex_peak       {{^g_vertex\.u_vertex\.u_peak$}}
  gv_vertex_assoc      {{^g_vertex\.u_vertex\.u_assoc$}}
}

# Kept instances that hold units. u_feat is no unit itself, and u_csr holds
# the spy. The wrappers without a kept module of their own (u_link_align,
# u_model_bank, u_menu and the pair array) are flattened, so their units sit
# at the top level or in u_feat under dotted names.
set unit_containers {u_feat u_csr}

# The sort of the 12-lane input is laid out as the units of its split, which
# the caller asks for with GV_SORT_SPLIT. gv_sort keeps its own event and sum
# registers (gv_sort_events) and holds the group of each type. The jet group
# holds the jet compares and the jet rank and select.
if {[info exists ::env(GV_SORT_SPLIT)] && $::env(GV_SORT_SPLIT) eq "1"} {
  dict unset unit_members gv_sort
  dict set unit_members gv_sort_events     {{^u_sort$}}
  dict set unit_members gv_sort_jet_pairs  {{^u_sort/g_group\[0\]\.u_group/u_pairs$}}
  dict set unit_members gv_sort_jet_select {{^u_sort/g_group\[0\]\.u_group/u_select$}}
  dict set unit_members gv_sort_egam       {{^u_sort/g_group\[1\]\.u_group$}}
  dict set unit_members gv_sort_muon_tau   {{^u_sort/g_group\[([23])\]\.u_group$}}
  lappend unit_containers u_sort u_sort/g_group\[0\].u_group
}

# A driver pin that a tie cell drives, directly or through buffers and
# inverters, carries a constant and has no arrival to budget
proc constant_pin {pin depth} {
  set cell [get_cells -quiet -of_objects $pin]
  if {$cell eq ""} {
    return 0
  }
  set ref [get_property $cell ref_name]
  if {[string match TIE* $ref]} {
    return 1
  }
  if {$depth == 0 || ![regexp {^(BUF|INV|HB)} $ref]} {
    return 0
  }
  foreach input [get_pins -quiet -of_objects $cell] {
    if {[get_property $input direction] ne "input"} {
      continue
    }
    set net [get_nets -quiet -of_objects $input]
    if {$net eq ""} {
      return 0
    }
    foreach driver [sta::net_driver_pins $net] {
      return [constant_pin $driver [expr {$depth - 1}]]
    }
  }
  return 0
}

# Instances directly below a path, the top level for an empty path
proc child_cells {path} {
  if {$path eq ""} {
    return [get_cells -quiet *]
  }
  return [get_cells -quiet [string map {[ \\[ ] \\]} $path]/*]
}

# Group of an instance path, or an empty string
proc unit_group {name} {
  foreach {unit patterns} $::unit_members {
    foreach pattern $patterns {
      set match [regexp -inline $pattern $name]
      if {[llength $match] > 0} {
        return [expr {[llength $match] > 1 ? "$unit\[[lindex $match 1]\]" : $unit}]
      }
    }
  }
  return ""
}

# Group of a leaf pin from the longest unit instance path that holds it
proc pin_group {pin_name} {
  set best ""
  set best_length 0
  dict for {path group} $::unit_paths {
    set length [string length $path]
    if {$length > $best_length && [string equal -length [expr {$length + 1}] "$path/" $pin_name]} {
      set best $group
      set best_length $length
    }
  }
  return $best
}

set budgets [expr {[info exists ::env(GV_UNIT_BUDGETS)] && $::env(GV_UNIT_BUDGETS) eq "1"}]

if {$budgets} {
  set unit_paths [dict create]
  foreach container [concat [list ""] $unit_containers] {
    foreach cell [child_cells $container] {
      set name [get_full_name $cell]
      set group [unit_group $name]
      if {$group ne ""} {
        dict set unit_paths $name $group
      }
    }
  }

  # Arrival at each driver pin whose net enters another unit, worst per group
  set drivers [dict create]
  set missing [list]
  foreach {unit patterns} $unit_members {
    set found 0
    dict for {path group} $unit_paths {
      if {[regexp "^[regsub {\[\d+\]$} $group {}]$" $unit]} {
        set found 1
      }
    }
    if {!$found} {
      lappend missing $unit
    }
  }

  sta::redirect_file_begin $out/units.rpt
  puts "unit budgets, input delay [format %.1f $in_max]"
  foreach unit $missing {
    puts "missing $unit"
  }
  set crossings 0
  set constants [dict create]
  dict for {path group} $unit_paths {
    foreach pin [get_pins -quiet [string map {[ \\[ ] \\]} $path]/*] {
      if {[get_property $pin direction] ne "input"} {
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      foreach driver [sta::net_driver_pins $net] {
        set driver_name [get_full_name $driver]
        # A chip input port has the same input delay as a unit input
        if {[string first / $driver_name] < 0} {
          continue
        }
        set from [pin_group $driver_name]
        if {$from eq $group} {
          continue
        }
        incr crossings
        if {![dict exists $drivers $driver_name] && ![dict exists $constants $driver_name]} {
          set arrival_path [sta::vertex_worst_arrival_path [lindex [$driver vertices] 0] max]
          if {$arrival_path eq "NULL" && [constant_pin $driver 4]} {
            dict set constants $driver_name 1
            continue
          }
          set arrival [expr {$arrival_path eq "NULL" ? "none" : [$arrival_path arrival] * 1e12}]
          dict set drivers $driver_name [list $from $arrival [get_full_name $pin] $driver]
        }
      }
    }
  }

  # One line per driver pin later than the input delay, with the slack of the
  # worst whole path through it, and the worst pin of each driving group
  set worst [dict create]
  dict for {driver_name entry} $drivers {
    lassign $entry from arrival to driver
    set key [expr {$from eq "" ? "none" : $from}]
    if {![dict exists $worst $key] || ($arrival ne "none" &&
        ([lindex [dict get $worst $key] 0] eq "none" || $arrival > [lindex [dict get $worst $key] 0]))} {
      dict set worst $key [list $arrival $driver_name $to]
    }
    if {$arrival eq "none" || $arrival > $in_max || $from eq ""} {
      set paths [find_timing_paths -through $driver -path_delay max -scenes WC \
        -group_path_count 1 -endpoint_path_count 1]
      set slack [expr {[llength $paths] > 0 ? [slack_text [get_property [lindex $paths 0] slack]] : "none"}]
      puts "late $key $driver_name $to [expr {$arrival eq "none" ? "none" : [format %.1f $arrival]}] $slack"
    }
  }
  dict for {key entry} $worst {
    lassign $entry arrival driver_name to
    puts "unit $key [expr {$arrival eq "none" ? "none" : [format %.1f $arrival]}] $driver_name $to"
  }
  puts "constants [dict size $constants]"
  puts "drivers [dict size $drivers] crossings $crossings"
  sta::redirect_file_end
}
