// The wrap test preloads the counters with force, which Verilator reports as
// a second driver of their always_ff.
-Wno-MULTIDRIVEN
// The shared random source, APB master and register block port list
dv/unit/common/tb_rng_pkg.sv
dv/unit/common/tb_apb_driver.sv
dv/unit/common/tb_csr_dut.sv
