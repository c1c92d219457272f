rtl/gv_final.sv
