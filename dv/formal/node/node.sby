# =============================================================================
# node.sby : node compare lemmas
# =============================================================================

[tasks]
rows smt
range smt
bias smt
operands smt
level0 pdr
level1 pdr
level2 pdr
level3 pdr
level4 pdr
prefix smt
compare smt
capture smt

[options]
mode prove
depth 1
capture: depth 2
timeout 120

[engines]
# The levels take abc pdr, which decides them faster than smtbmc with yices.
# Bitwuzla and z3 did not decide level 0 within two minutes.
pdr: abc pdr
smt: smtbmc yices

[script]
read_slang --top gv_tree_node_formal gv_pkg.sv gv_tree_node.sv gv_tree_node_formal.sv
prep -top gv_tree_node_formal
flatten
opt_clean

# Lemmas of one task are asserted and the others removed
rows: chformal -remove c:* c:*.a_digit c:*.a_digit_sum %u %d
range: chformal -remove c:* c:*.a_range %d
bias: chformal -remove c:* c:a_bias %d
operands: chformal -remove c:* c:a_operands %d
prefix: chformal -remove c:* c:a_prefix %d
capture: chformal -remove c:* c:a_capture %d
level0: chformal -remove c:* c:g_level[0].a_level %d
level1: chformal -remove c:* c:g_level[1].a_level %d
level2: chformal -remove c:* c:g_level[2].a_level %d
level3: chformal -remove c:* c:g_level[3].a_level %d
level4: chformal -remove c:* c:g_level[4].a_level %d

# Each level is proved for any rows at its input
level0: cutpoint w:u_dut.g_level[0].g_group[*].a w:u_dut.g_level[0].g_group[*].b w:u_dut.g_level[0].g_group[*].d
level1: cutpoint w:u_dut.g_level[1].g_group[*].a w:u_dut.g_level[1].g_group[*].b w:u_dut.g_level[1].g_group[*].d
level2: cutpoint w:u_dut.g_level[2].g_group[*].a w:u_dut.g_level[2].g_group[*].b w:u_dut.g_level[2].g_group[*].d
level3: cutpoint w:u_dut.g_level[3].g_group[*].a w:u_dut.g_level[3].g_group[*].b w:u_dut.g_level[3].g_group[*].d
level4: cutpoint w:u_dut.g_level[4].g_group[*].a w:u_dut.g_level[4].g_group[*].b w:u_dut.g_level[4].g_group[*].d
prefix: cutpoint w:u_dut.save_sum w:u_dut.save_carry

# The compare holds for any rows, sign and products that meet the other lemmas
compare: chformal -remove c:*.a_digit c:*.a_digit_sum c:a_capture %u %u
compare: chformal -assert2assume c:* c:a_compare %d
compare: cutpoint w:u_dut.row w:u_dut.sum_negative w:weight_product

[files]
rows: ../../../build/formal/node/rows_pkg/gv_pkg.sv
range: ../../../build/formal/node/range_pkg/gv_pkg.sv
bias: ../../../build/formal/node/bias_pkg/gv_pkg.sv
operands: ../../../build/formal/node/operands_pkg/gv_pkg.sv
level0: ../../../build/formal/node/level0_pkg/gv_pkg.sv
level1: ../../../build/formal/node/level1_pkg/gv_pkg.sv
level2: ../../../build/formal/node/level2_pkg/gv_pkg.sv
level3: ../../../build/formal/node/level3_pkg/gv_pkg.sv
level4: ../../../build/formal/node/level4_pkg/gv_pkg.sv
prefix: ../../../build/formal/node/prefix_pkg/gv_pkg.sv
compare: ../../../build/formal/node/compare_pkg/gv_pkg.sv
capture: ../../../build/formal/node/capture_pkg/gv_pkg.sv
../../../rtl/gv_tree_node.sv
gv_tree_node_formal.sv
