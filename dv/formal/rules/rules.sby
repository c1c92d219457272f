# =============================================================================
# rules.sby : trigger rule count proof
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
read_slang --unroll-limit 20000 --top gv_final_rules_formal gv_pkg.sv gv_final.sv gv_final_rules_formal.sv
prep -top gv_final_rules_formal
flatten
cutpoint w:u_dut.candidate
opt_clean

[files]
prove: ../../../build/formal/rules/prove_pkg/gv_pkg.sv
../../../rtl/gv_final.sv
gv_final_rules_formal.sv
