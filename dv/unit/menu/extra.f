rtl/gv_menu.sv
