# =============================================================================
# M142.eqy : weight clip at the clip value proved harmless
# =============================================================================

# The mutant also clips a track whose pT equals the clip value. The clipped
# weight is then the clip value, which is that pT, so the weight is the same
# in both, and nothing else reads the clip decision.

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_vertex_pkg.sv ../../../rtl/gv_vertex_select.sv --top gv_vertex_select
prep -top gv_vertex_select

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_vertex_pkg.sv rtl/gv_vertex_select.sv --top gv_vertex_select
prep -top gv_vertex_select

# Ports and registers
[match gv_vertex_select]
nodefault
gold-match *_r,i_*,o_*

[collect gv_vertex_select]
join *

# SAT ran past ten minutes on the held track registers although gold and gate
# are the same logic there, so the partitions are proved by PDR, whose AIG
# merges them
[strategy pdr]
use sby
engine abc pdr
