# =============================================================================
# M77.eqy : spare read-data sink of gv_ram_1rw proved harmless
# =============================================================================

# The mutated condition only decides whether the sink wire of the spare macro
# bits exists, and that wire drives nothing. Proved for the 128 x 24 array of
# lane-table level 4, two rows of fakeram7_64x25.

# Gold from the repository
[gold]
read_slang -D GV_ASAP7 -G DEPTH=128 -G WIDTH=24 ../../../rtl/asap7/fakeram7_64x25.sv ../../../rtl/common/gv_ram_1rw.sv --top gv_ram_1rw
blackbox fakeram7_64x25
prep -top gv_ram_1rw

# Gate from the mutated copy, the working directory
[gate]
read_slang -D GV_ASAP7 -G DEPTH=128 -G WIDTH=24 rtl/asap7/fakeram7_64x25.sv rtl/common/gv_ram_1rw.sv --top gv_ram_1rw
blackbox fakeram7_64x25
prep -top gv_ram_1rw

# Ports and registers
[match gv_ram_1rw]
nodefault
gold-match *_r,i_*,o_*

[collect gv_ram_1rw]
join *

[strategy sat]
use sat
depth 10
