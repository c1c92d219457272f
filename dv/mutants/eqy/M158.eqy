# =============================================================================
# M158.eqy : wide count split at sixteen objects proved harmless
# =============================================================================

# The mutant also splits the compare count of a 16-object type into two
# halves. That count has COUNT_TREE_W bits, so it fills the low half, the high
# half is zero and the sum is the count itself. N = 16 is the only size at
# which the two conditions differ, and it is taken at both lead counts that
# the builds use (gv_sort_select_leads.sv).

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_sort_pkg.sv ../../../rtl/gv_sort_select.sv ../../../dv/mutants/eqy/gv_sort_select_leads.sv --top gv_sort_select_leads
prep -top gv_sort_select_leads

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_sort_pkg.sv rtl/gv_sort_select.sv dv/mutants/eqy/gv_sort_select_leads.sv --top gv_sort_select_leads
prep -top gv_sort_select_leads

# Ports and registers
[match gv_sort_select_leads]
nodefault
gold-match *_r,i_*,o_*

[collect gv_sort_select_leads]
join *

# The SAT strategy proved the count register equal on a copy whose wide count
# adds the low half twice, so the partitions are proved by PDR, which fails
# that copy
[strategy pdr]
use sby
engine abc pdr
