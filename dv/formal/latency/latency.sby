# =============================================================================
# latency.sby : latency line proof
# =============================================================================

[tasks]
prove
reduced

[options]
prove: mode prove
prove: depth 3
reduced: mode prove
timeout 1800

[engines]
prove: smtbmc yices
reduced: abc pdr

[script]
read_slang --top gv_final_latency_formal gv_pkg.sv gv_final.sv gv_final_latency_formal.sv
prep -top gv_final_latency_formal
flatten
cutpoint w:u_dut.accept
opt_clean

[files]
prove: ../../../build/formal/latency/prove_pkg/gv_pkg.sv
reduced: ../../../build/formal/latency/reduced_pkg/gv_pkg.sv
../../../rtl/gv_final.sv
gv_final_latency_formal.sv
