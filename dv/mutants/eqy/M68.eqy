# =============================================================================
# M68.eqy : reset value of the read sequence flag proved unobservable
# =============================================================================

# The flag leaves the alignment in the aligned event. The unpacker and the sort
# register it in every clock, but gv_feat and the spy input stage take it only
# with the event valid, which reset clears, and the flag is overwritten at the
# first edge after reset. The proof is run on gv_top, so every reader of the
# flag is in it and the block ports are compared.

# Units that cannot see the flag are moved into one cell, which is then cut
# out with the two spy RAMs, so their inputs are proved equal and their
# outputs are shared free inputs. Of the vertex unit only the track selection
# takes the aligned event, so the histogram, peak and association parts join
# the cell and the selection stays in the proof. One cell gives each net that
# crosses the cut one port, where a cut per unit would compare the feature
# copies once for every tree lane. The spy RAMs are cut apart from it because
# the nets of their ports have no names, and submod would number them
# differently in gold and gate. The cut leaves no memory in the design. It is
# made before the reset cycle, which sets the same register values as when it
# follows it and saves four minutes a side.

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_mass_pkg.sv ../../../rtl/gv_vertex_pkg.sv ../../../rtl/common/gv_delay.sv ../../../rtl/common/gv_ram_1r1w.sv ../../../rtl/common/gv_ram_1rw.sv ../../../rtl/gv_link_pkg.sv ../../../rtl/gv_lane_rx.sv ../../../rtl/gv_link_events.sv ../../../rtl/gv_link_align.sv ../../../rtl/gv_unpack.sv ../../../rtl/gv_sort.sv ../../../rtl/gv_vertex_csa.sv ../../../rtl/gv_vertex_select.sv ../../../rtl/gv_vertex_hist.sv ../../../rtl/gv_vertex_peak.sv ../../../rtl/gv_vertex_assoc.sv ../../../rtl/gv_vertex.sv ../../../rtl/gv_mass_term.sv ../../../rtl/gv_pair_mass.sv ../../../rtl/gv_pair_entry.sv ../../../rtl/gv_pair.sv ../../../rtl/gv_feat.sv ../../../rtl/gv_lane_tables.sv ../../../rtl/gv_swap.sv ../../../rtl/gv_model_bank_window.sv ../../../rtl/gv_model_bank_tables.sv ../../../rtl/gv_model_bank.sv ../../../rtl/gv_tree_node.sv ../../../rtl/gv_tree_lane.sv ../../../rtl/gv_side_band.sv ../../../rtl/gv_score.sv ../../../rtl/gv_menu_feat_cut.sv ../../../rtl/gv_menu_score_cut.sv ../../../rtl/gv_menu_trig.sv ../../../rtl/gv_menu.sv ../../../rtl/gv_final.sv ../../../rtl/gv_rate.sv ../../../rtl/gv_spy.sv ../../../rtl/gv_readout.sv ../../../rtl/gv_csr_pkg.sv ../../../rtl/gv_csr_decode.sv ../../../rtl/gv_csr_counters.sv ../../../rtl/gv_csr.sv ../../../rtl/gv_top.sv --top gv_top --best-effort-hierarchy
hierarchy -top gv_top
setattr -mod -set keep_hierarchy 1 gv_tree_lane* gv_model_bank* gv_lane_rx* gv_pair* gv_delay* gv_score* gv_menu* gv_final* gv_readout* gv_rate* gv_csr_counters* gv_csr_decode* gv_vertex_hist* gv_vertex_peak* gv_vertex_assoc* gv_ram_1rw*
flatten
submod -name gv_cut gv_top/t:gv_tree_lane* gv_top/t:gv_model_bank* gv_top/t:gv_lane_rx* gv_top/t:gv_pair* gv_top/t:gv_delay* gv_top/t:gv_score* gv_top/t:gv_menu* gv_top/t:gv_final* gv_top/t:gv_readout* gv_top/t:gv_rate* gv_top/t:gv_csr_counters* gv_top/t:gv_csr_decode* gv_top/t:gv_vertex_hist* gv_top/t:gv_vertex_peak* gv_top/t:gv_vertex_assoc*
expose -evert gv_top/t:gv_cut gv_top/t:gv_ram_1rw* %u
hierarchy -top gv_top
prep -top gv_top
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_top

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_mass_pkg.sv rtl/gv_vertex_pkg.sv rtl/common/gv_delay.sv rtl/common/gv_ram_1r1w.sv rtl/common/gv_ram_1rw.sv rtl/gv_link_pkg.sv rtl/gv_lane_rx.sv rtl/gv_link_events.sv rtl/gv_link_align.sv rtl/gv_unpack.sv rtl/gv_sort.sv rtl/gv_vertex_csa.sv rtl/gv_vertex_select.sv rtl/gv_vertex_hist.sv rtl/gv_vertex_peak.sv rtl/gv_vertex_assoc.sv rtl/gv_vertex.sv rtl/gv_mass_term.sv rtl/gv_pair_mass.sv rtl/gv_pair_entry.sv rtl/gv_pair.sv rtl/gv_feat.sv rtl/gv_lane_tables.sv rtl/gv_swap.sv rtl/gv_model_bank_window.sv rtl/gv_model_bank_tables.sv rtl/gv_model_bank.sv rtl/gv_tree_node.sv rtl/gv_tree_lane.sv rtl/gv_side_band.sv rtl/gv_score.sv rtl/gv_menu_feat_cut.sv rtl/gv_menu_score_cut.sv rtl/gv_menu_trig.sv rtl/gv_menu.sv rtl/gv_final.sv rtl/gv_rate.sv rtl/gv_spy.sv rtl/gv_readout.sv rtl/gv_csr_pkg.sv rtl/gv_csr_decode.sv rtl/gv_csr_counters.sv rtl/gv_csr.sv rtl/gv_top.sv --top gv_top --best-effort-hierarchy
hierarchy -top gv_top
setattr -mod -set keep_hierarchy 1 gv_tree_lane* gv_model_bank* gv_lane_rx* gv_pair* gv_delay* gv_score* gv_menu* gv_final* gv_readout* gv_rate* gv_csr_counters* gv_csr_decode* gv_vertex_hist* gv_vertex_peak* gv_vertex_assoc* gv_ram_1rw*
flatten
submod -name gv_cut gv_top/t:gv_tree_lane* gv_top/t:gv_model_bank* gv_top/t:gv_lane_rx* gv_top/t:gv_pair* gv_top/t:gv_delay* gv_top/t:gv_score* gv_top/t:gv_menu* gv_top/t:gv_final* gv_top/t:gv_readout* gv_top/t:gv_rate* gv_top/t:gv_csr_counters* gv_top/t:gv_csr_decode* gv_top/t:gv_vertex_hist* gv_top/t:gv_vertex_peak* gv_top/t:gv_vertex_assoc*
expose -evert gv_top/t:gv_cut gv_top/t:gv_ram_1rw* %u
hierarchy -top gv_top
prep -top gv_top
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_top

# Registers, block ports and the pins of the cut, less the flag itself, whose
# name now ends in _r, and the registers that carry it without its valid. The
# sort valid also drives the cut, so its logic is added to every partition
# that reads it.
[match gv_top]
nodefault
gold-nomatch u_link_align.u_events.o_read_sequence_error_r,u_unpack.info_r,u_unpack.info_valid_r,u_sort.info_r
gold-match *_r,i_*,o_*,gv_cut.*,u_csr.g_spy.u_spy.u_in_ram.*,u_csr.g_spy.u_spy.u_rec_ram.*

[collect gv_top]
join *

[partition gv_top]
amend u_sort.valid_r,gv_cut.u_sort.valid_r

[strategy sat]
use sat
depth 10

# SAT took nine minutes on the held bins of the track selection and had not
# finished after fourteen on its held tracks, although gold and gate are the
# same logic there, so those two partitions are proved by PDR, whose AIG
# merges them
[strategy pdr]
use sby
engine abc pdr
pin gv_top.g_vertex.u_vertex.u_select.hist_r
pin gv_top.g_vertex.u_vertex.u_select.track_r
noapply *
