# =============================================================================
# M12.eqy : reset value of run_const_r proved unobservable
# =============================================================================

# run_const_r is read only in the completing cycle of a register access
# (reg_ready_r), where it gates the write enables and PSLVERR. Table and spy
# completions take their error from the response instead. reg_ready_r rises
# only at the edge after a setup phase, directly or through hold_r, and that
# setup phase reloads run_const_r, so its reset value never reaches an output.

# The rate and spy units are the same in both. Once the reset cycle has set
# their registers, their instances are cut out and their pins become ports of
# gv_csr, so their inputs are proved equal and their outputs are shared free
# inputs. read_slang flattens the design unless told to keep the hierarchy, and
# it names each kept module after its instance (gv_spy$gv_csr.g_spy.u_spy),
# hence the hierarchy option and the type patterns.

# Gold from the repository, started after one reset cycle
[gold]
read_slang ../../../rtl/gv_pkg.sv ../../../rtl/common/gv_ram_1rw.sv ../../../rtl/gv_rate.sv ../../../rtl/gv_spy.sv ../../../rtl/gv_csr_pkg.sv ../../../rtl/gv_csr_decode.sv ../../../rtl/gv_csr_counters.sv ../../../rtl/gv_csr.sv --top gv_csr --best-effort-hierarchy
prep -top gv_csr
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_csr
expose -evert gv_csr/t:gv_rate* gv_csr/t:gv_spy* %u
flatten
hierarchy -top gv_csr

# Gate from the mutated copy, the working directory
[gate]
read_slang rtl/gv_pkg.sv rtl/common/gv_ram_1rw.sv rtl/gv_rate.sv rtl/gv_spy.sv rtl/gv_csr_pkg.sv rtl/gv_csr_decode.sv rtl/gv_csr_counters.sv rtl/gv_csr.sv --top gv_csr --best-effort-hierarchy
prep -top gv_csr
sim -clock i_clk -resetn i_rst_n -n 1 -w gv_csr
expose -evert gv_csr/t:gv_rate* gv_csr/t:gv_spy* %u
flatten
hierarchy -top gv_csr

# The write enables (wr_en) are cut as well, so the run-constant check is proved
# in a small partition of its own. Left in the rule_r partition, with both
# register decodes and 76 bits of state, its induction step ran past 3,000 s.

# Ports, registers and write enables, less the mutant and the registers gating
# its use
[match gv_csr]
nodefault
gold-nomatch run_const_r,reg_ready_r,hold_r
gold-match *_r,i_*,o_*,u_rate.*,g_spy.u_spy.*,wr_en

# Read data and error logic share pready, so it is kept whole in them
[collect gv_csr]
bind o_pready
join *

[strategy sat]
use sat
depth 10
