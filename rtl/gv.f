rtl/gv_pkg.sv
rtl/gv_mass_pkg.sv
rtl/gv_vertex_pkg.sv
rtl/common/gv_delay.sv
rtl/common/gv_ram_1r1w.sv
rtl/common/gv_ram_1rw.sv
rtl/gv_link_pkg.sv
rtl/gv_lane_rx.sv
rtl/gv_link_events.sv
rtl/gv_link_align.sv
rtl/gv_unpack.sv
rtl/gv_sort_pkg.sv
rtl/gv_sort_pairs.sv
rtl/gv_sort_select.sv
rtl/gv_sort_group.sv
rtl/gv_sort.sv
rtl/gv_vertex_csa.sv
rtl/gv_vertex_select.sv
rtl/gv_vertex_hist.sv
rtl/gv_vertex_peak.sv
rtl/gv_vertex_assoc.sv
rtl/gv_vertex.sv
rtl/gv_mass_term.sv
rtl/gv_pair_mass.sv
rtl/gv_pair_entry.sv
rtl/gv_pair.sv
rtl/gv_feat.sv
rtl/gv_lane_tables.sv
rtl/gv_swap.sv
rtl/gv_model_bank_window.sv
rtl/gv_model_bank_tables.sv
rtl/gv_model_bank.sv
rtl/gv_tree_node.sv
rtl/gv_tree_lane.sv
rtl/gv_side_band.sv
rtl/gv_score.sv
rtl/gv_menu_feat_cut.sv
rtl/gv_menu_score_cut.sv
rtl/gv_menu_trig.sv
rtl/gv_menu.sv
rtl/gv_final.sv
rtl/gv_rate.sv
rtl/gv_spy.sv
rtl/gv_readout.sv
rtl/gv_csr_pkg.sv
rtl/gv_csr_decode.sv
rtl/gv_csr_counters.sv
rtl/gv_csr.sv
rtl/gv_top.sv
