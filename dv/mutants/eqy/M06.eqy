# =============================================================================
# M06.eqy : reset value of vd_rd_crc_r proved unobservable
# =============================================================================

# The verdict pulse is overwritten at the first edge after reset and is only
# merged into a read (rd_active_r), which reset also clears, so its reset
# value never reaches an output.

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_lane_rx.sv --top gv_lane_rx
prep -top gv_lane_rx
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_lane_rx

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_lane_rx.sv --top gv_lane_rx
prep -top gv_lane_rx
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_lane_rx

# Ports and registers, less the mutant and the registers gating its use
[match gv_lane_rx]
nodefault
gold-nomatch vd_rd_crc_r,rd_active_r
gold-match *_r,i_*,o_*

[collect gv_lane_rx]
join *

[strategy sat]
use sat
depth 10
