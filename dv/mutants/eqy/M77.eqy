# =============================================================================
# M77.eqy : spare read-data sink of the single-port wrapper proved harmless
# =============================================================================

# The mutated condition differs from the original only where the macro columns
# fit the word exactly, and there its part-select is reversed, so the mutant
# does not elaborate. At every other shape the condition has the same value in
# both, and it only adds or removes a sink wire that drives nothing. The proof
# takes the wrapper at each single-port shape of the ASAP7 mapping that the
# block and the RAM unit tests use and at which the mutant elaborates
# (gv_ram_shapes.sv). The macro instances are cut out, so their inputs are
# proved equal and their read data are free inputs shared by gold and gate.

# Gold from the repository
[gold]
read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL ../../../rtl/common/gv_ram_1rw.sv ../../../rtl/asap7/gv_fakeram_1rw_model.sv ../../../rtl/asap7/fakeram7_2048x39.sv ../../../rtl/asap7/fakeram7_256x256.sv ../../../rtl/asap7/fakeram7_256x32.sv ../../../rtl/asap7/fakeram7_128x64.sv ../../../rtl/asap7/fakeram7_64x28.sv ../../../rtl/asap7/fakeram7_64x25.sv ../../../rtl/asap7/fakeram7_64x21.sv ../../../rtl/asap7/fakeram7_256x34.sv ../../../dv/mutants/eqy/gv_ram_shapes.sv --top gv_ram_1rw_shapes --best-effort-hierarchy
prep -top gv_ram_1rw_shapes
setattr -mod -set keep_hierarchy 1 fakeram7_*
flatten
expose -evert gv_ram_1rw_shapes/t:fakeram7_*
hierarchy -top gv_ram_1rw_shapes

# Gate from the mutated copy, the working directory
[gate]
read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL rtl/common/gv_ram_1rw.sv rtl/asap7/gv_fakeram_1rw_model.sv rtl/asap7/fakeram7_2048x39.sv rtl/asap7/fakeram7_256x256.sv rtl/asap7/fakeram7_256x32.sv rtl/asap7/fakeram7_128x64.sv rtl/asap7/fakeram7_64x28.sv rtl/asap7/fakeram7_64x25.sv rtl/asap7/fakeram7_64x21.sv rtl/asap7/fakeram7_256x34.sv dv/mutants/eqy/gv_ram_shapes.sv --top gv_ram_1rw_shapes --best-effort-hierarchy
prep -top gv_ram_1rw_shapes
setattr -mod -set keep_hierarchy 1 fakeram7_*
flatten
expose -evert gv_ram_1rw_shapes/t:fakeram7_*
hierarchy -top gv_ram_1rw_shapes

# Ports, registers and the cut macro pins
[match gv_ram_1rw_shapes]
nodefault
gold-match *_r,i_*,o_*,*u_macro*

[collect gv_ram_1rw_shapes]
join *

[strategy sat]
use sat
depth 2
