# =============================================================================
# readout.sby : record FIFO and DAQ stream proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top gv_readout_formal gv_pkg.sv gv_ram_1r1w_contract.sv gv_readout.sv gv_readout_formal.sv
prep -top gv_readout_formal
setundef -undriven -anyseq
memory_map
opt -full

[files]
prove: ../../../build/formal/readout/prove_pkg/gv_pkg.sv
cover: ../../../build/formal/readout/cover_pkg/gv_pkg.sv
../../../rtl/gv_readout.sv
gv_ram_1r1w_contract.sv
gv_readout_formal.sv
