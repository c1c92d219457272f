# =============================================================================
# M68.eqy : reset value of rd_seq_err_r proved unobservable
# =============================================================================

# The flag leaves only in the aligned event, which reset makes invalid, and is
# overwritten at the first edge after reset. The proof compares the alignment
# outputs with the event payload qualified by its valid, as every reader takes
# it. The delay line, unpacker, final stage and spy buffer read the flag only
# with that valid.

# The lane outputs are matched too, so the lanes are proved apart from the
# alignment logic that reads them

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_lane_rx.sv ../../../rtl/gv_link_align.sv ../../../dv/mutants/eqy/eqy_align_view.sv --top eqy_align_view
prep -top eqy_align_view
sim -clock i_clk -resetn i_rst_n -n 1 -w eqy_align_view
flatten

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_lane_rx.sv rtl/gv_link_align.sv ../../../dv/mutants/eqy/eqy_align_view.sv --top eqy_align_view
prep -top eqy_align_view
sim -clock i_clk -resetn i_rst_n -n 1 -w eqy_align_view
flatten

# Ports and registers, less the mutant and the valid that qualifies it
[match eqy_align_view]
nodefault
gold-nomatch u_align.rd_seq_err_r,u_align.rd_valid_r
gold-match *_r,i_*,o_*,*.o_*

[collect eqy_align_view]
join *

[strategy sat]
use sat
depth 10
