dv/unit/link_align/tb_align_model_pkg.sv
dv/unit/link_align/tb_align_stim_pkg.sv
