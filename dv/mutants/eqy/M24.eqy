# =============================================================================
# M24.eqy : unused-input sinks of gv_score proved harmless
# =============================================================================

# The mutated condition only adds or removes the sink wires of the class and
# base inputs, which drive nothing. Proved with 4 lanes, because the
# condition does not depend on the lane count.

# Gold from the repository
[gold]
read_slang -G TREE_LANES=4 ../../../rtl/gv_pkg.sv ../../../rtl/gv_score.sv --top gv_score
prep -top gv_score

# Gate from the mutated copy, the working directory
[gate]
read_slang -G TREE_LANES=4 rtl/gv_pkg.sv rtl/gv_score.sv --top gv_score
prep -top gv_score

# Ports and registers
[match gv_score]
nodefault
gold-match *_r,i_*,o_*

[collect gv_score]
join *

[strategy sat]
use sat
depth 2
