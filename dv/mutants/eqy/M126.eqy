# =============================================================================
# M126.eqy : first-digit test of the Booth rows proved harmless
# =============================================================================

# The increment of a negative digit is placed in the row of the next digit,
# two bits below it. The mutated test also places one for the first digit, at
# bit -2 of its row, which lies outside the row, so the write is dropped and
# every row is the same as in the original.

# Gold from the repository
[gold]
read_slang -DSYNTHESIS ../../../rtl/gv_pkg.sv ../../../rtl/gv_tree_node.sv --top gv_tree_node
prep -top gv_tree_node

# Gate from the mutated copy, the working directory
[gate]
read_slang -DSYNTHESIS rtl/gv_pkg.sv rtl/gv_tree_node.sv --top gv_tree_node
prep -top gv_tree_node

# Ports and registers
[match gv_tree_node]
nodefault
gold-match *_r,i_*,o_*

[collect gv_tree_node]
join *

# The node's product rows are too hard for SAT, even where gold and gate are
# the same logic, so the partitions are proved by PDR, whose AIG merges them
[strategy pdr]
use sby
engine abc pdr
