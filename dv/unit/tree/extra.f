rtl/gv_lane_tables.sv
rtl/gv_model_bank_window.sv
rtl/gv_model_bank_tables.sv
rtl/gv_model_bank.sv
rtl/gv_tree_lane.sv
dv/unit/tree/tb_tree_pkg.sv
dv/unit/tree/tb_tree_env.sv
-DGV_ASAP7
rtl/asap7/gv_fakeram_1rw_model.sv
rtl/asap7/fakeram7_64x25.sv
rtl/asap7/fakeram7_256x32.sv
