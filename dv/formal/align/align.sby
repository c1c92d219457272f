# =============================================================================
# align.sby : lane frame store proof and the full-store rule
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 60
timeout 3000

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang --top gv_link_align_formal gv_pkg.sv gv_lane_rx.sv gv_link_align.sv gv_link_align_formal.sv
bmc: read_slang --top gv_link_align_formal gv_pkg.sv gv_lane_rx.sv gv_link_align.sv gv_link_align_formal.sv
cover: read_slang -D GV_FULL_STORE_COVER --top gv_link_align_formal gv_pkg.sv gv_lane_rx.sv gv_link_align.sv gv_link_align_formal.sv
prep -top gv_link_align_formal
flatten
opt_clean
setundef -undriven -anyseq

[files]
prove: ../../../build/formal/align/prove_pkg/gv_pkg.sv
bmc: ../../../build/formal/align/bmc_pkg/gv_pkg.sv
cover: ../../../build/formal/align/cover_pkg/gv_pkg.sv
../../../rtl/gv_lane_rx.sv
../../../rtl/gv_link_align.sv
gv_link_align_formal.sv
