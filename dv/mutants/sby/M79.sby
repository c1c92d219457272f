# =============================================================================
# M79.sby : macro condition of the two-port wrapper
# =============================================================================

# The mutated condition differs from the original only for an array of at most
# 4,096 bits, where it drives the read data from both the flops and a macro and
# neither Verilator nor slang elaborates it, and for a macro array deeper than
# 128 words, which the original refuses with its fatal error. The miter checks
# read data against the repository's wrapper at every two-port shape of the
# ASAP7 mapping that the block and the RAM unit tests use, bounded at 10 clocks
# from any RAM contents. The cover task shows that a read is compared.

[tasks]
readout
unit_deep
unit_shallow
cover

[options]
~cover: mode bmc
~cover: depth 10
cover: mode cover
cover: depth 6

[engines]
smtbmc yices

[script]
readout:         read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1r1w_miter_config -G DEPTH=96 -G WIDTH=128
unit_deep:       read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1r1w_miter_config -G DEPTH=128 -G WIDTH=96
cover:           read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1r1w_miter_config -G DEPTH=128 -G WIDTH=96
unit_shallow:    read_slang -DGV_ASAP7 -DSYNTHESIS -DFORMAL --libmap ram.map --top gv_ram_1r1w_miter_config -G DEPTH=64 -G WIDTH=128
prep -top gv_ram_1r1w_miter
setundef -undriven -anyseq

# Gold from the repository, gate from the mutated copy, the working directory
[files]
gold/common ../../../rtl/common
gold/asap7 ../../../rtl/asap7
gate/common rtl/common
gate/asap7 rtl/asap7
dv/mutants/sby/gv_ram_1r1w_miter.sv

[file ram.map]
library gold gold/*/*.sv;
library gate gate/*/*.sv;
library work gv_ram_1r1w_miter.sv, config.sv;

[file config.sv]
config gv_ram_1r1w_miter_config;
  design work.gv_ram_1r1w_miter;
  instance gv_ram_1r1w_miter.u_gold liblist gold;
  instance gv_ram_1r1w_miter.u_gate liblist gate;
endconfig
