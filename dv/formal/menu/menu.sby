# =============================================================================
# menu.sby : pending feature result proof
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 24
timeout 1800

[engines]
smtbmc yices

[script]
read_slang --top gv_menu_formal gv_pkg.sv gv_menu_feat_cut.sv gv_menu_score_cut.sv gv_menu_trig.sv gv_menu.sv gv_menu_formal.sv
prep -top gv_menu_formal
flatten
cutpoint w:u_dut.u_feat_cut.group_pass
opt_clean

[files]
prove: ../../../build/formal/menu/prove_pkg/gv_pkg.sv
../../../rtl/gv_menu_feat_cut.sv
../../../rtl/gv_menu_score_cut.sv
../../../rtl/gv_menu_trig.sv
../../../rtl/gv_menu.sv
gv_menu_formal.sv
