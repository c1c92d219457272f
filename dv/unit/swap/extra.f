// The shared random source, APB master and register block port list
dv/unit/common/tb_rng_pkg.sv
dv/unit/common/tb_apb_driver.sv
dv/unit/common/tb_csr_dut.sv
