# =============================================================================
# M134.eqy : zero pad of the feature span proved harmless
# =============================================================================

# The mutant pads the feature vector with N_FEAT more zero entries than the
# span holds. The concatenation is then cut to the span's width from the top,
# so the extra zeros are dropped and the span is the same in both.

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_menu_feat_cut.sv --top gv_menu_feat_cut
prep -top gv_menu_feat_cut

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_menu_feat_cut.sv --top gv_menu_feat_cut
prep -top gv_menu_feat_cut

# Ports and registers
[match gv_menu_feat_cut]
nodefault
gold-match *_r,i_*,o_*

[collect gv_menu_feat_cut]
join *

# The 256-way feature select is slow for SAT although gold and gate are the
# same logic, so the partitions are proved by PDR, whose AIG merges them
[strategy pdr]
use sby
engine abc pdr
