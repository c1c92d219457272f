rtl/gv_readout.sv
