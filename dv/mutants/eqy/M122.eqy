# =============================================================================
# M122.eqy : leaf row offset of the table window proved unchanged
# =============================================================================

# The leaf row is taken in the width of the word offset within a lane block
# (11 bits), where adding TBL_LEAF0 (1024) gives the same value as taking it
# away, so gold and gate have the same logic.

# Gold from the repository
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_model_bank_window.sv --top gv_model_bank_window
prep -top gv_model_bank_window

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_model_bank_window.sv --top gv_model_bank_window
prep -top gv_model_bank_window

# Ports and registers
[match gv_model_bank_window]
nodefault
gold-match *_r,i_*,o_*

[collect gv_model_bank_window]
join *

[strategy sat]
use sat
depth 2
