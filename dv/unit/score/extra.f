rtl/gv_score.sv
