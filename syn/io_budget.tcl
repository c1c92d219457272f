# =============================================================================
# io_budget.tcl : port delays of a laid-out unit taken from its own clock tree
# =============================================================================

# Before the clock tree is built, the port delays of syn/constraint.sdc count
# from the ideal clock edge, as do the unit's own flops. Once the tree is
# built, the unit's flops see its insertion delay, while a port delay that
# still counts from the ideal edge stands for a neighbouring flop with no
# clock tree at all. In the block every unit's flops hang on one balanced
# clock, so a neighbour launches and captures at about the latency of this
# unit's own flops. Once the tree is built, every port delay therefore counts
# from the clock at the register clock pin of this unit that the clock reaches
# first, and STA takes that pin's clock arrival at each corner. The delay
# values themselves, the reset tree budget among them, are read from the
# variables of syn/constraint.sdc, so the two files cannot disagree. STA keeps
# one reference pin for the minimum and maximum delay of a port, so the
# earliest pin serves both. That is the worse case for input hold and output
# setup, and it leaves input setup and output hold optimistic by at most the
# unit's own clock skew.
#
# Sourced after the clock tree (syn/cts_repair.tcl) and in the routed timing
# of syn/sta.tcl, with the SDC's clock propagated.

# The flow sources this file from inside a proc, so the path is kept global
set ::gv_io_budget_sdc [file join [file dirname [file normalize [info script]]] constraint.sdc]

# The clock period and port delay variables of the SDC, evaluated in a
# namespace of their own. A missing variable or a period other than the
# clock's is an error.
proc gv_io_budget_values {} {
  set names {clk_period in_max in_min out_max out_min rst_tree rst_max}
  foreach name $names {
    namespace eval ::gv_sdc [list variable $name]
  }
  set f [open $::gv_io_budget_sdc]
  foreach line [split [read $f] "\n"] {
    if {[regexp {^\s*set\s+(\w+)\s} $line -> name] && $name in $names} {
      namespace eval ::gv_sdc $line
    }
  }
  close $f
  foreach name $names {
    if {![info exists ::gv_sdc::$name]} {
      error "io_budget: no $name in $::gv_io_budget_sdc"
    }
  }
  set period [get_property [get_clocks core_clock] period]
  if {abs($period - $::gv_sdc::clk_period) > 0.001} {
    error "io_budget: clock period $period is not the SDC's $::gv_sdc::clk_period"
  }
}

proc gv_io_budget {} {
  # Register clock pin that the clock reaches first, from the rise edge
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks core_clock]
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*[-0-9.]+\s+network latency (\S+)$} $text -> first]} {
    error "io_budget: no clock latency of core_clock in: $text"
  }
  set pin [get_pins $first]

  gv_io_budget_values
  set inputs  [all_inputs -no_clocks]
  set outputs [all_outputs]
  set_input_delay  -clock core_clock -max $::gv_sdc::in_max  -reference_pin $pin $inputs
  set_input_delay  -clock core_clock -min $::gv_sdc::in_min  -reference_pin $pin $inputs
  set_output_delay -clock core_clock -max $::gv_sdc::out_max -reference_pin $pin $outputs
  set_output_delay -clock core_clock -min $::gv_sdc::out_min -reference_pin $pin $outputs
  set reset [get_ports -quiet i_rst_n]
  if {[llength $reset] > 0} {
    set_input_delay -clock core_clock -max $::gv_sdc::rst_max -reference_pin $pin $reset
  }
  puts "io_budget: port delays count from the clock at $first"
}
