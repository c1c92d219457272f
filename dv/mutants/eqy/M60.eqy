# =============================================================================
# M60.eqy : sum normalization loop bound proved harmless
# =============================================================================

# The longer loop only reads sum bits above its top bit. Such a read is X, so
# its if statement never assigns, and the shift is the one the short loop finds.

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_mass_pkg.sv ../../../rtl/gv_mass_term.sv ../../../rtl/gv_pair_mass.sv --top gv_pair_mass
prep -top gv_pair_mass

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_mass_pkg.sv rtl/gv_mass_term.sv rtl/gv_pair_mass.sv --top gv_pair_mass
prep -top gv_pair_mass

# Ports and registers
[match gv_pair_mass]
nodefault
gold-match *_r,i_*,o_*

[collect gv_pair_mass]
join *

[strategy sat]
use sat
depth 10
