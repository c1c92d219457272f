# =============================================================================
# M79.eqy : macro condition of the two-port wrapper proved harmless
# =============================================================================

# The mutated condition differs from the original only for an array of at most
# 4,096 bits, where it drives the read data from both the flops and a macro and
# the mutant does not elaborate, and for a macro array deeper than 128 words,
# which the original refuses with its fatal error. The proof takes the wrapper
# at each two-port shape of the ASAP7 mapping that the block and the RAM unit
# tests use (gv_ram_shapes.sv), where the condition has the same value in both.
# The macro instances are cut out, so their inputs are proved equal and their
# read data are free inputs shared by gold and gate.

# Gold from the repository
[gold]
read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL ../../../rtl/common/gv_ram_1r1w.sv ../../../rtl/asap7/fakeregfile_128x64.sv ../../../rtl/asap7/fakeregfile_64x64.sv ../../../dv/mutants/eqy/gv_ram_shapes.sv --top gv_ram_1r1w_shapes --best-effort-hierarchy
prep -top gv_ram_1r1w_shapes
setattr -mod -set keep_hierarchy 1 fakeregfile_*
flatten
expose -evert gv_ram_1r1w_shapes/t:fakeregfile_*
hierarchy -top gv_ram_1r1w_shapes

# Gate from the mutated copy, the working directory
[gate]
read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL rtl/common/gv_ram_1r1w.sv rtl/asap7/fakeregfile_128x64.sv rtl/asap7/fakeregfile_64x64.sv dv/mutants/eqy/gv_ram_shapes.sv --top gv_ram_1r1w_shapes --best-effort-hierarchy
prep -top gv_ram_1r1w_shapes
setattr -mod -set keep_hierarchy 1 fakeregfile_*
flatten
expose -evert gv_ram_1r1w_shapes/t:fakeregfile_*
hierarchy -top gv_ram_1r1w_shapes

# Ports, registers and the cut macro pins
[match gv_ram_1r1w_shapes]
nodefault
gold-match *_r,i_*,o_*,*u_macro*

[collect gv_ram_1r1w_shapes]
join *

[strategy sat]
use sat
depth 2
