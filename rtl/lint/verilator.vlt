`verilator_config

// The package holds every shared constant of the block, and some of them are
// used only by software and testbenches.
lint_off -rule UNUSEDPARAM -file "*rtl/gv_pkg.sv"

// The register map package is shared by gv_csr and its sub-units, and each of
// them, linted alone, uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/gv_csr_pkg.sv"

// The mass-squared tables are used by gv_mass_term only, so every other module
// linted alone leaves them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/gv_mass_pkg.sv"

// The delay line checks its output against its input DEPTH clocks earlier, and
// the cost of that long $past is in simulation only.
lint_off -rule TICKCOUNT -file "*rtl/common/gv_delay.sv"

// The compressor rows of the node compare are one array whose levels feed
// each other, which Verilator would otherwise take for a combinational loop.
split_var -module "gv_tree_node" -var "row"
