# =============================================================================
# M79.eqy : macro condition of gv_ram_1r1w proved harmless
# =============================================================================

# Every two-port array of 128 words or fewer is over the flop threshold, so
# the mutated condition selects the same macros. Proved for the 128 x 96 array
# of the RAM unit test, two columns of fakeregfile_128x64.

# Gold from the repository
[gold]
read_slang -D GV_ASAP7 -G DEPTH=128 -G WIDTH=96 ../../../rtl/asap7/fakeregfile_128x64.sv ../../../rtl/common/gv_ram_1r1w.sv --top gv_ram_1r1w
blackbox fakeregfile_128x64
prep -top gv_ram_1r1w

# Gate from the mutated copy, the working directory
[gate]
read_slang -D GV_ASAP7 -G DEPTH=128 -G WIDTH=96 rtl/asap7/fakeregfile_128x64.sv rtl/common/gv_ram_1r1w.sv --top gv_ram_1r1w
blackbox fakeregfile_128x64
prep -top gv_ram_1r1w

# Ports and registers
[match gv_ram_1r1w]
nodefault
gold-match *_r,i_*,o_*

[collect gv_ram_1r1w]
join *

[strategy sat]
use sat
depth 10
