# =============================================================================
# M06.eqy : reset value of vd_rd_crc_r proved unobservable
# =============================================================================

# The verdict pulse is merged only into a read (rd_active_r), which is cleared
# by reset too, and it is overwritten at the first edge after reset.

# Run inside the mutated copy: gold is the repository, gate is the copy.
# Both start from the state after one reset cycle.
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_lane_rx.sv --top gv_lane_rx
prep -top gv_lane_rx
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_lane_rx

[gate]
read_slang rtl/gv_pkg.sv rtl/gv_lane_rx.sv --top gv_lane_rx
prep -top gv_lane_rx
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_lane_rx

# Ports and registers are matched, except the mutated register and the
# register that gates its use
[match gv_lane_rx]
nodefault
gold-nomatch vd_rd_crc_r,rd_active_r
gold-match *_r,i_*,o_*

[collect gv_lane_rx]
join *

[strategy sat]
use sat
depth 10
