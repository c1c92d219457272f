# =============================================================================
# M68.eqy : reset value of the read sequence flag proved unobservable
# =============================================================================

# The flag leaves the alignment in the aligned event. The unpacker and the sort
# register it in every clock, but gv_feat and the spy input stage take it only
# with the event valid, which reset clears, and the flag is overwritten at the
# first edge after reset. The proof is run on gv_top, so every reader of the
# flag is in it and the block ports are compared.

# Units that never see the flag are read as black boxes. The sort groups and
# the spy RAMs have more than one shape, so they are kept whole instead,
# because a black box takes the ports of its first shape. These cells, the
# track selection and the wide data registers of the feature unit, the
# unpacker and the spy input stage are moved into one cell, which is cut out.
# Its inputs are then proved equal and its outputs are free inputs shared by
# gold and gate. autoname gives the nets that cross the cut the same names in
# gold and gate, where submod would number them in any order.

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_mass_pkg.sv ../../../rtl/gv_vertex_pkg.sv ../../../rtl/common/gv_delay.sv ../../../rtl/common/gv_ram_1r1w.sv ../../../rtl/common/gv_ram_1rw.sv ../../../rtl/gv_link_pkg.sv ../../../rtl/gv_lane_rx.sv ../../../rtl/gv_link_events.sv ../../../rtl/gv_link_align.sv ../../../rtl/gv_unpack.sv ../../../rtl/gv_sort_pkg.sv ../../../rtl/gv_sort_pairs.sv ../../../rtl/gv_sort_select.sv ../../../rtl/gv_sort_group.sv ../../../rtl/gv_sort.sv ../../../rtl/gv_vertex_csa.sv ../../../rtl/gv_vertex_select.sv ../../../rtl/gv_vertex_hist.sv ../../../rtl/gv_vertex_peak.sv ../../../rtl/gv_vertex_assoc.sv ../../../rtl/gv_vertex.sv ../../../rtl/gv_mass_term.sv ../../../rtl/gv_pair_mass.sv ../../../rtl/gv_pair_entry.sv ../../../rtl/gv_pair.sv ../../../rtl/gv_feat.sv ../../../rtl/gv_lane_tables.sv ../../../rtl/gv_swap.sv ../../../rtl/gv_model_bank_window.sv ../../../rtl/gv_model_bank_tables.sv ../../../rtl/gv_model_bank.sv ../../../rtl/gv_tree_node.sv ../../../rtl/gv_tree_lane.sv ../../../rtl/gv_side_band.sv ../../../rtl/gv_score.sv ../../../rtl/gv_menu_feat_cut.sv ../../../rtl/gv_menu_score_cut.sv ../../../rtl/gv_menu_trig.sv ../../../rtl/gv_menu.sv ../../../rtl/gv_final.sv ../../../rtl/gv_rate.sv ../../../rtl/gv_spy.sv ../../../rtl/gv_readout.sv ../../../rtl/gv_csr_pkg.sv ../../../rtl/gv_csr_decode.sv ../../../rtl/gv_csr_counters.sv ../../../rtl/gv_csr.sv ../../../rtl/gv_top.sv --top gv_top --best-effort-hierarchy --blackboxed-module gv_lane_rx --blackboxed-module gv_pair --blackboxed-module gv_model_bank --blackboxed-module gv_tree_lane --blackboxed-module gv_side_band --blackboxed-module gv_score --blackboxed-module gv_menu --blackboxed-module gv_final --blackboxed-module gv_readout --blackboxed-module gv_csr_decode --blackboxed-module gv_csr_counters --blackboxed-module gv_rate --blackboxed-module gv_vertex_hist --blackboxed-module gv_vertex_peak --blackboxed-module gv_vertex_assoc
hierarchy -top gv_top -purge_lib
setattr -mod -set keep_hierarchy 1 gv_sort_group* gv_ram_1rw*
flatten
opt_clean
autoname gv_top
select -set data gv_top/w:u_feat.copy_r gv_top/w:u_feat.raw_r %u gv_top/w:u_feat.g_track.track_r %u gv_top/w:u_unpack.slot_r %u gv_top/w:u_csr.g_spy.u_spy.stage_r %u %ci1 gv_top/t:$dff %i
select -set vertex gv_top/w:g_vertex.u_vertex.u_select.* %ci1 gv_top/t:* %i
submod -name gv_cut gv_top/t:gv_* @vertex %u @data %u gv_top/t:gv_ram_1rw* %d
expose -evert gv_top/t:gv_cut gv_top/t:gv_ram_1rw* %u
hierarchy -top gv_top -purge_lib
prep -top gv_top
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_top

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_mass_pkg.sv rtl/gv_vertex_pkg.sv rtl/common/gv_delay.sv rtl/common/gv_ram_1r1w.sv rtl/common/gv_ram_1rw.sv rtl/gv_link_pkg.sv rtl/gv_lane_rx.sv rtl/gv_link_events.sv rtl/gv_link_align.sv rtl/gv_unpack.sv rtl/gv_sort_pkg.sv rtl/gv_sort_pairs.sv rtl/gv_sort_select.sv rtl/gv_sort_group.sv rtl/gv_sort.sv rtl/gv_vertex_csa.sv rtl/gv_vertex_select.sv rtl/gv_vertex_hist.sv rtl/gv_vertex_peak.sv rtl/gv_vertex_assoc.sv rtl/gv_vertex.sv rtl/gv_mass_term.sv rtl/gv_pair_mass.sv rtl/gv_pair_entry.sv rtl/gv_pair.sv rtl/gv_feat.sv rtl/gv_lane_tables.sv rtl/gv_swap.sv rtl/gv_model_bank_window.sv rtl/gv_model_bank_tables.sv rtl/gv_model_bank.sv rtl/gv_tree_node.sv rtl/gv_tree_lane.sv rtl/gv_side_band.sv rtl/gv_score.sv rtl/gv_menu_feat_cut.sv rtl/gv_menu_score_cut.sv rtl/gv_menu_trig.sv rtl/gv_menu.sv rtl/gv_final.sv rtl/gv_rate.sv rtl/gv_spy.sv rtl/gv_readout.sv rtl/gv_csr_pkg.sv rtl/gv_csr_decode.sv rtl/gv_csr_counters.sv rtl/gv_csr.sv rtl/gv_top.sv --top gv_top --best-effort-hierarchy --blackboxed-module gv_lane_rx --blackboxed-module gv_pair --blackboxed-module gv_model_bank --blackboxed-module gv_tree_lane --blackboxed-module gv_side_band --blackboxed-module gv_score --blackboxed-module gv_menu --blackboxed-module gv_final --blackboxed-module gv_readout --blackboxed-module gv_csr_decode --blackboxed-module gv_csr_counters --blackboxed-module gv_rate --blackboxed-module gv_vertex_hist --blackboxed-module gv_vertex_peak --blackboxed-module gv_vertex_assoc
hierarchy -top gv_top -purge_lib
setattr -mod -set keep_hierarchy 1 gv_sort_group* gv_ram_1rw*
flatten
opt_clean
autoname gv_top
select -set data gv_top/w:u_feat.copy_r gv_top/w:u_feat.raw_r %u gv_top/w:u_feat.g_track.track_r %u gv_top/w:u_unpack.slot_r %u gv_top/w:u_csr.g_spy.u_spy.stage_r %u %ci1 gv_top/t:$dff %i
select -set vertex gv_top/w:g_vertex.u_vertex.u_select.* %ci1 gv_top/t:* %i
submod -name gv_cut gv_top/t:gv_* @vertex %u @data %u gv_top/t:gv_ram_1rw* %d
expose -evert gv_top/t:gv_cut gv_top/t:gv_ram_1rw* %u
hierarchy -top gv_top -purge_lib
prep -top gv_top
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_top

# Registers, block ports and the pins of the cut, less the flag register and
# the registers that carry the flag or the valid beside it. The three valids
# also drive the cut under names of their own, so their logic is added to
# every partition that reads them there (amend).
[match gv_top]
nodefault
gold-nomatch u_link_align.u_events.o_read_sequence_error_r,u_link_align.u_events.o_read_valid_r,u_unpack.info_r,u_unpack.info_valid_r,u_sort.info_r,u_sort.valid_r
gold-match *_r,i_*,o_*,gv_cut.*,u_csr.g_spy.u_spy.u_in_ram.*,u_csr.g_spy.u_spy.u_rec_ram.*

[collect gv_top]
join *

[partition gv_top]
amend gv_cut.u_link_align.u_events.o_read_valid_r
amend gv_cut.u_unpack.info_valid_r
amend gv_cut.u_sort.valid_r

# SAT induction at depth 1 proves every partition whose registers are all
# matched. A partition that holds the valid pipeline needs more, so it falls
# through to PDR. The event fields of gv_feat go to PDR directly, because the
# valid reaches them through five registers.
[strategy sat]
use sat
depth 1
noapply gv_top.u_feat.info_r

[strategy pdr]
use sby
engine abc pdr
