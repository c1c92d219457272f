rtl/gv_lane_tables.sv
rtl/gv_model_bank.sv
rtl/gv_tree_lane.sv
dv/unit/tree/tb_tree_pkg.sv
dv/unit/tree/tb_tree_env.sv
