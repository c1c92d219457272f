`verilator_config

// The top-level harness writes table words straight into the macro model
// arrays with +preload=ram, so the arrays are kept public and writable.
public_flat_rw -module "gv_fakeram_1rw_model" -var "mem_r"
