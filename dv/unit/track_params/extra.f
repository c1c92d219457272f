// The shared random source
dv/unit/common/tb_rng_pkg.sv
