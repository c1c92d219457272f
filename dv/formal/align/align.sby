# =============================================================================
# align.sby : lane frame store proof
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 1800

[engines]
smtbmc yices

[script]
prove: read_slang --top gv_link_align_formal gv_pkg.sv gv_link_pkg.sv gv_lane_rx.sv gv_link_events.sv gv_link_align.sv gv_link_align_formal.sv
cover: read_slang -D GV_STORE_COVER --top gv_link_align_formal gv_pkg.sv gv_link_pkg.sv gv_lane_rx.sv gv_link_events.sv gv_link_align.sv gv_link_align_formal.sv
prep -top gv_link_align_formal
flatten
opt_clean
setundef -undriven -anyseq

[files]
prove: ../../../build/formal/align/prove_pkg/gv_pkg.sv
cover: ../../../build/formal/align/cover_pkg/gv_pkg.sv
../../../rtl/gv_link_pkg.sv
../../../rtl/gv_lane_rx.sv
../../../rtl/gv_link_events.sv
../../../rtl/gv_link_align.sv
gv_link_align_formal.sv
