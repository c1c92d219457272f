# =============================================================================
# swap.sby : model swap proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top gv_swap_formal gv_pkg.sv gv_swap.sv gv_swap_formal.sv
prep -top gv_swap_formal

[files]
prove: ../../../build/formal/swap/prove_pkg/gv_pkg.sv
cover: ../../../build/formal/swap/cover_pkg/gv_pkg.sv
../../../rtl/gv_swap.sv
gv_swap_formal.sv
