# =============================================================================
# M77.sby : spare read-data sink of the single-port wrapper
# =============================================================================

# The mutated condition differs from the original only where the columns fit
# the word exactly, and there its part-select is reversed, so neither Verilator
# nor slang elaborates it. The miter checks read data against the repository's
# wrapper at every single-port shape of the ASAP7 mapping that the block and
# the RAM unit tests use and at which the mutant builds, which leaves out the
# 256 x 32 leaf rows. The check is bounded at 10 clocks from any RAM contents,
# and at 6 clocks for the two spy shapes. The cover task shows that a read is
# compared.

[tasks]
level3 small
level4 small
level5 small
unit_columns small
spy_input large
spy_record large
cover

[options]
small: mode bmc
small: depth 10
large: mode bmc
large: depth 6
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
level3:       read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=64 -G WIDTH=24
level4:       read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=128 -G WIDTH=24
cover:        read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=128 -G WIDTH=24
level5:       read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=256 -G WIDTH=24
unit_columns: read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=512 -G WIDTH=48
spy_input:    read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=2048 -G WIDTH=928
spy_record:   read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1rw_miter_config -G DEPTH=512 -G WIDTH=384
prep -top gv_ram_1rw_miter
setundef -undriven -anyseq

# Gold from the repository, gate from the mutated copy, the working directory
[files]
gold/common ../../../rtl/common
gold/asap7 ../../../rtl/asap7
gate/common rtl/common
gate/asap7 rtl/asap7
dv/mutants/sby/gv_ram_1rw_miter.sv

[file ram.map]
library gold gold/*/*.sv;
library gate gate/*/*.sv;
library work gv_ram_1rw_miter.sv, config.sv;

[file config.sv]
config gv_ram_1rw_miter_config;
  design work.gv_ram_1rw_miter;
  instance gv_ram_1rw_miter.u_gold liblist gold;
  instance gv_ram_1rw_miter.u_gate liblist gate;
endconfig
