# =============================================================================
# M50.eqy : reset value of rule_shift_r proved unobservable
# =============================================================================

# The extra shift after reset loads the entering and leaving bits from the
# reset history, which is all ones, so the count step it causes adds one and
# removes one.

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/gv_final.sv --top gv_final
prep -top gv_final
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_final

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/gv_final.sv --top gv_final
prep -top gv_final
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_final

# Ports and registers, less the mutant and the registers it drives
[match gv_final]
nodefault
gold-nomatch rule_shift_r,rule_step_r,rule_enter_r,rule_leave_r
gold-match *_r,i_*,o_*

# The history reset value is what cancels the extra count step, so the history
# and the counts are proved together
[collect gv_final]
join *
group history_r rule_count_r

[strategy sat]
use sat
depth 10
