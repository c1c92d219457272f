# =============================================================================
# M117.eqy : direction register loop bound of the tree lane proved harmless
# =============================================================================

# The direction registers exist for levels 0 to 4. The longer loop adds levels
# 5 and 6, whose writes fall outside dir_r and are dropped, so every register
# is loaded as in the original.

# Gold from the repository
[gold]
read_slang -DSYNTHESIS ../../../rtl/gv_pkg.sv ../../../rtl/gv_tree_node.sv ../../../rtl/gv_tree_lane.sv --top gv_tree_lane
prep -top gv_tree_lane

# Gate from the mutated copy, the working directory
[gate]
read_slang -DSYNTHESIS rtl/gv_pkg.sv rtl/gv_tree_node.sv rtl/gv_tree_lane.sv --top gv_tree_lane
prep -top gv_tree_lane

# Ports and registers
[match gv_tree_lane]
nodefault
gold-match *_r,i_*,o_*

[collect gv_tree_lane]
join *

# The node's product rows are too hard for SAT, even where gold and gate are
# the same logic, so the partitions are proved by PDR, whose AIG merges them
[strategy pdr]
use sby
engine abc pdr
