rtl/gv_menu_feat_cut.sv
rtl/gv_menu_score_cut.sv
rtl/gv_menu_trig.sv
rtl/gv_menu.sv
