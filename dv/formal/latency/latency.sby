# =============================================================================
# latency.sby : latency line proof
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang --top gv_final_latency_formal gv_pkg.sv gv_final.sv gv_final_latency_formal.sv
prep -top gv_final_latency_formal
flatten
cutpoint w:u_dut.accept
opt_clean

[files]
prove: ../../../build/formal/latency/prove_pkg/gv_pkg.sv
../../../rtl/gv_final.sv
gv_final_latency_formal.sv
