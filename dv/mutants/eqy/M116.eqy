# =============================================================================
# M116.eqy : span bound of the node sign prefix tree proved unchanged
# =============================================================================

# The prefix loop doubles its span from 1 while it is below NODE_SUM_W - 1
# (25), so it runs at spans 1, 2, 4, 8 and 16. A bound of NODE_SUM_W + 1 (27)
# adds no span, because the next one is 32, so gold and gate have the same
# logic.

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
