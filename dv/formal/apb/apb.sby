# =============================================================================
# apb.sby : APB refusal proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top gv_csr_formal --blackboxed-module gv_rate --blackboxed-module gv_spy --blackboxed-module gv_csr_counters gv_pkg.sv gv_ram_1rw.sv gv_rate.sv gv_spy.sv gv_csr_pkg.sv gv_csr_decode.sv gv_csr_counters.sv gv_csr.sv gv_csr_formal.sv
prep -top gv_csr_formal
cutpoint -blackbox
flatten
opt_clean

[files]
prove: ../../../build/formal/apb/prove_pkg/gv_pkg.sv
cover: ../../../build/formal/apb/cover_pkg/gv_pkg.sv
../../../rtl/common/gv_ram_1rw.sv
../../../rtl/gv_rate.sv
../../../rtl/gv_spy.sv
../../../rtl/gv_csr_pkg.sv
../../../rtl/gv_csr_decode.sv
../../../rtl/gv_csr_counters.sv
../../../rtl/gv_csr.sv
gv_csr_formal.sv
