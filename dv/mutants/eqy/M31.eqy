# =============================================================================
# M31.eqy : delta-phi segment bound proved unreachable
# =============================================================================

# The delta-eta term has all 128 segments, so neither bound can be met there.
# The delta-phi term has 65, and its argument is a folded phi difference of at
# most 2048, so segment 65 and above are never looked up. The design is
# flattened to keep the fold and the lookup in one partition.

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_mass_pkg.sv ../../../rtl/gv_mass_term.sv ../../../rtl/gv_pair_mass.sv ../../../rtl/gv_pair_entry.sv ../../../rtl/gv_pair.sv --top gv_pair
prep -top gv_pair
flatten

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_mass_pkg.sv rtl/gv_mass_term.sv rtl/gv_pair_mass.sv rtl/gv_pair_entry.sv rtl/gv_pair.sv --top gv_pair
prep -top gv_pair
flatten

# Ports and registers
[match gv_pair]
nodefault
gold-match *_r,i_*,o_*

[collect gv_pair]
join *

[strategy sat]
use sat
depth 10
