# =============================================================================
# gv_csr_cut.tcl : gv_csr layout unit without its spy
# =============================================================================

# The spy is laid out as a unit of its own and is read here as a blackbox. Its
# instance is replaced by ports of gv_csr, named after the spy port with the
# direction seen from gv_csr.
yosys expose -evert gv_csr/t:gv_spy

# Spy inputs that come straight from gv_top
foreach port {i_clk i_rst_n i_open i_in_valid i_in i_rec_valid i_rec i_rec_number} {
  yosys delete -port gv_csr/w:g_spy.u_spy.$port
}
yosys delete -port gv_csr/w:i_spy_valid gv_csr/w:i_spy_in gv_csr/w:i_rec_valid gv_csr/w:i_rec \
  gv_csr/w:i_rec_number

# Ports to and from the spy
yosys cd gv_csr
foreach port {i_freeze i_release i_rd_valid i_rd_entry i_rd_word i_rd_page} {
  yosys rename g_spy.u_spy.$port o_spy_[string range $port 2 end]
}
foreach port {o_rd_valid o_rd_data o_running o_freezing o_frozen o_newest o_held} {
  yosys rename g_spy.u_spy.$port i_spy_[string range $port 2 end]
}
yosys cd
