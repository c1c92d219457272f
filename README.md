# Gravina-BDT

Gravina-BDT is a fixed-latency boosted-decision-tree trigger processor for a
collider experiment's level-1 trigger. It takes an event every 8 clocks from
eight skewed input lanes, checks and aligns them against the start-of-event
marker, sorts the objects, builds a 128-entry feature vector, evaluates 256 trees
of depth six in 32 tree lanes, forms up to four class scores and 64 trigger bits,
applies prescales, vetoes and the accept mask, and places every decision exactly
LATENCY clocks after its marker. The block is written in SystemVerilog for one
533 MHz clock on ASAP7.

The ports, registers and behaviour are specified in the interface
specification. The unit partition and cycle plan are in the design notes, the
review findings in the design review record and the tests in the test plan. The
four documents are in `doc/`. Software sees the block through the C register
header `sw/include/gv_regs.h`. This is release 1.1, which adds oblique splits
to release 1.0: the BUILD register reads major version 1, minor version 1 and
natural latency 58, and `CHANGELOG.md` lists what each release holds. The known
issues below are open in this release.

## Block diagram

```
 marker, tag                                                    APB4
     |                                                            |
     v                                                            v
 8 lanes --> gv_link_align --> gv_unpack --> gv_sort --> gv_feat         gv_csr ---- gv_rate
 64-bit      frames, CRC,      typed         leading     128 keys,         |    \    (64 counters)
             tags, flags,      slots         objects     gv_pair,          |     \
             read at T+25         |                      level copies      |      gv_spy
                                  |                         |              |      (512 events)
                                  |                         v              v
                                  |         32 x gv_tree_lane <--> gv_model_bank, gv_swap
                                  |                         |      (two banks, table window,
                                  |                         v       swap on a tag)
                                  |                     gv_score --> gv_menu --> gv_final --> decision
                                  |                                              rules,       at T+LATENCY
                                  |                                              latency line
                                  |                                                 |
                                  +----------------> spy inputs          gv_readout --> DAQ stream,
                                                                         32 records     busy
```

## Features

Built and tested:

- Alignment of eight lanes with four frame stores each, CRC-16, attribution by
  tag, the skew window, the four lane flags, truncated, stray and duplicate
  frames, the marker rules and the aligned read at marker + 25.
- Typed objects, the leading 4 jets, 2 e/gamma, 2 muons and 2 taus, and feature
  entries 0 to 55 (raw, counts, sums and derived) with six per-level copies.
- The pairwise entries 56 to 127: delta-eta, wrapped delta-phi and the 16-bit
  mass-squared code of the 24 pairs, from constant segment tables and 16x16
  multiplies in five stages.
- Two banks of every model table. Per lane and bank the roots and the sibling
  pairs of levels 1 and 2 are in flops, and the pair tables of levels 3 to 5
  and the leaf rows are in 22 ASAP7 macros per lane behind the RAM wrapper
  (16 `fakeram7_64x28`, 4 `fakeram7_128x64` and 2 `fakeram7_256x32`). The
  table window on the inactive bank writes single node words into a stored
  pair by read, merge and write. RAM read data is random in simulation after
  any clock without a read, and every test passes with it.
- The model swap armed on a tag: each event's bank from its own tag while armed,
  the commit at two in-sequence tags, the drain to the last decision of the old
  bank, cancel, and the refusal codes. The arm is checked against registered
  state (a SWAP_CTRL write takes one wait state), so no event or lane input
  reaches an output port through logic.
- 32 tree lanes of 8 trees with oblique splits: every node goes right when
  wa * ka + wb * kb >= threshold, on two features with signed 8-bit weights and
  a signed 25-bit threshold, and takes its default direction when a used
  feature is invalid. An axis split of release 1.0 is wa = 1, wb = 0. Each
  level reads its sibling pair one level ahead, selects the node and both
  feature entries in one clock and compares in the next (radix-4 Booth rows, a
  carry-save tree and the sign of the 26-bit difference).
- Per-class scores with 24-bit saturation, 64 cuts on scores or features, 64
  trigger bits.
- Integer prescales, veto and accept masks, four trigger rules (at most N
  accepts in any W consecutive events, W from 1 to 256) with the rule flags in
  the record, and the latency line with LATENCY from 58 to 255.
- The readout FIFO of 32 decision records, the DAQ AXI4-Stream port with busy
  hysteresis, DAQ_STATUS and the drop count.
- 64 rate counters with boundary snapshots and SNAP_SEQ, and the 512-event spy
  buffer of inputs and decisions with freeze and release.
- The APB4 register block with run constants, error counters and the table
  window, and the C register header.

## Build and test

The per-commit check is `make ci`, which runs `make lint`, `make coverage`,
`make elab`, `make mutants` and `make formal` side by side. `make coverage` runs
the tests of `make test` with coverage on, so every test runs once in CI. The
five checks share one job slot per core through the make jobserver, which the
test and mutant runners and SymbiYosys also take their jobs from, so a machine
with few cores runs them more slowly but never runs more jobs than cores
against the wall-clock limits of the tests and proofs (`CI_JOBS` sets the slot
count).

`.ci/run` of a clean clone of release 1.1 with an empty home directory, held
to two cores of an eight-core machine (`taskset -c 0,1`) while the other six
ran the 8-lane synthesis, netlist simulations and small proof runs, passed in
1 h 30 min 25 s of wall time (`make ci` 5,407 s) and 177.5 CPU-minutes
(10,090 s user and 560 s system) at 2.86 GB peak, within CI's 120 minutes and
under the budget of 200 CPU-minutes. That run was of the commit before the
twelve node lemma tasks joined `make formal`, which took 50 s in all on an
unloaded machine. In release 1.0 the same held run took 1 h 41 min 29 s and
198.7 CPU-minutes.
The last CI run of the previous main, on eight cores with nothing else
running, took 25 min 20 s. `.ci/run` of the final commit, held to six cores
beside one layout, passed in 36 min 35 s and 209.7 CPU-minutes, since CPU time
grows when more jobs share the cores.

| Target | What it runs |
|---|---|
| `make lint` | The Verible format check, Verilator `-Wall` and slang on the default build, on the build without the pairwise unit, the spy buffer and multi-class scoring, and on the 8-lane build, each also with the ASAP7 macro mapping, and a check that the generated mass-squared table package matches its generator |
| `make test` | Unit testbenches and top-level harness tests on fixed seeds, from random initial state, with assertions on. The top-level tests run in three builds: the default build, the minimum build and the 8-lane build, which runs the tests that do not depend on the lane count (test plan, section 3). The top-level harness and the tree unit test run the RAM wrappers on the ASAP7 macro models |
| `make coverage` | The tests of `make test` with Verilator line, toggle and cover-point coverage (line and cover points only in the top-level harness of every build and in the tree unit testbench, where toggle points make the runs over the tree lanes several times slower), merged, with each RTL file's figures. It fails on a test failure, on a cover point with no hit and on a file under 90% of its lines whose unreached lines are not listed with a reason (`dv/coverage/exclusions.txt`) |
| `make elab` | Yosys `read_slang` of the default, minimum and 8-lane builds, failing on any latch, combinational loop, undriven or multiply driven net, and on any path through logic from an event or lane input to an output port |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.txt`, each found by its text and applied to a copy. A row closed by a proof is proved again only when an input of the proof has changed since it was recorded in `dv/mutants/proved.tsv` |
| `make formal` | SymbiYosys proofs of the swap, the APB refusals, the readout FIFO, the menu pending queue, the trigger rule counts, the latency line, the lane frame stores and the node compare of `gv_tree_node` in twelve lemma tasks, and a simulation sweep of the node compare over every weight pair at the key and threshold limits (`dv/formal`, test plan section 4) |
| `make test-full` | The 200,000-event physics run and the long forms of eleven traffic tests that `make test` runs shorter (`dv/top/tests_full.txt`, outside CI) |
| `make mass` | The mass-squared codes of the pairwise unit against NumPy float64 over more than a million pairs (outside CI) |
| `make agreement` | Accept bits of top-level runs against a float64 evaluation over 105,000 events on ten ensembles, 85,000 of them with oblique nodes: onnxruntime's tree ensemble on axis-only ensembles, and a NumPy evaluation of the unrounded features in key units (`dv/scripts/oblique_eval.py`) on all, checked equal to onnxruntime's scores on the axis-only ones (outside CI; `make test` runs 6,300) |
| `make synth` | Synthesis of the 32-lane and 8-lane builds in the stock ASAP7 flow from `syn/config.mk` and `syn/constraint.sdc`, setup at the slow (WC) and hold at the fast (BC) corner at 533 MHz, every combinational port to port path, and cells, area and macros per unit (outside CI). It fails on negative slack, on a port to port path that starts at `i_evt_marker`, `i_evt_tag` or a lane input or has no stated reason, and on an output of a layout unit of the 8-lane build that reaches another unit later than the input delay of the SDC with no stated reason |
| `make pnr` | Layout of the 8-lane build unit by unit to detailed route, from the same config and SDC, with routed timing at both corners (outside CI). `make pnr UNIT=<module>` lays out one unit |
| `make gls` | One top-level test on the 8-lane netlist of `make synth` in Icarus, with every expected value from the C++ reference model, the synthesized netlists of single units under their own testbenches in Verilator, and from x through reset in Icarus (outside CI, over an hour). `T=top` runs the top-level test alone, and `T=top_mutant` and `T=top_mutant_raw` run it on a copy of the netlist with one deliberate fault each; several names (`T="top top_mutant top_mutant_raw"`) run side by side, built one at a time. The trace and its check on the RTL are made again only when a file they read has changed |

`make test T=<name>` runs one test and `make lint-units` lints each module alone.
`.ci/run` installs ccache, installs the Python packages into `build/venv`, checks the tools
(Verilator 5.052, slang, Yosys 0.69, eqy, SymbiYosys, Verible, Python 3.11) and
runs `make ci`. Everything generated goes under `build/`.

## Layout

The 8-lane build is far more than one run of the flow can route, so `make pnr`
lays it out unit by unit. Each unit goes through the stock ASAP7 flow of
OpenROAD-flow-scripts (`$FLOW_HOME`) with the unit as the design, the
parameters that the 8-lane `gv_top` gives it, and the one `syn/config.mk` and
`syn/constraint.sdc` that `make synth` uses. The SDC puts the same clock and the
same separate minimum and maximum delays on every non-clock port of whatever
design it is read for. After detailed route the flow extracts the parasitics,
`syn/sta.tcl` times the routed netlist at the WC and BC corners, and
`syn/pnr_report.py` prints cells, area, utilization, macros, wirelength, router
DRC count, setup and hold slack at both corners, run time and peak memory. A
unit fails on negative setup or hold slack at either corner, on any router DRC
violation, and on a missing or unreadable report. The work directory is
`build/pnr/<unit>/`.

`make pnr` runs the units below in this order, timing-critical first.

| Unit | Parameters | Contents |
|---|---|---|
| `gv_tree_lane` | | One tree lane with its six `gv_tree_node`, pins at one track on four layers |
| `gv_lane_tables` | `MULTICLASS_EN=1` | The tables of one tree lane, with 22 macros and a 6 um macro halo |
| `gv_pair_slice` | | One pair: its `gv_pair_entry` (deltas and level copies) with its `gv_pair_mass`, joined by `syn/gv_pair_slice.sv` |
| `gv_score` | `TREE_LANES=8`, `MULTICLASS_EN=1` | |
| `gv_menu_feat_cut` | | The feature cuts of `gv_menu` and their pending results |
| `gv_menu_score_trig` | | The score cuts and the trigger bits of `gv_menu`, joined by `syn/gv_menu_score_trig.sv` |
| `gv_final` | | |
| `gv_feat` | `PAIRWISE_EN=0` | Own logic only. The pairwise entries are laid out in `gv_pair_slice` |
| `gv_sort` | | |
| `gv_unpack` | | |
| `gv_lane_rx` | `LANE=0` | One of the eight lane receivers of `gv_link_align` |
| `gv_link_events` | | The marker rules, open events and read fields of `gv_link_align` |
| `gv_readout` | | With its two macros |
| `gv_csr` | `TREE_LANES=8`, all options on | With `gv_rate` and `gv_spy` (28 macros) |
| `gv_model_bank_tables` | `MULTICLASS_EN=1` | The model-wide tables of one bank of `gv_model_bank`. Both banks are instances of this unit, which differ only in the constant of the bank compare |
| `gv_model_bank_window` | `TREE_LANES=8`, `MULTICLASS_EN=1` | The table window of `gv_model_bank` |
| `gv_swap` | | The swap of `gv_model_bank` |
| `gv_side_band` | | The event side band of `gv_top`, three `gv_delay` lines from the feature hold to the lane results |

Every RTL module of the 8-lane build is laid out in the unit listed below. The
modules with no unit hold instances and wiring only.

| Module | Unit |
|---|---|
| `gv_top`, `gv_link_align`, `gv_pair`, `gv_model_bank`, `gv_menu` | none (instances and wiring) |
| `gv_tree_lane`, `gv_tree_node` | `gv_tree_lane`, one per tree lane |
| `gv_lane_tables`, and `gv_ram_1rw` under it | `gv_lane_tables`, one per tree lane |
| `gv_pair_entry`, `gv_pair_mass`, `gv_mass_term` | `gv_pair_slice`, one per pair |
| `gv_score` | `gv_score` |
| `gv_menu_feat_cut` | `gv_menu_feat_cut` |
| `gv_menu_score_cut`, `gv_menu_trig` | `gv_menu_score_trig` |
| `gv_final` | `gv_final` |
| `gv_feat` | `gv_feat` |
| `gv_sort` | `gv_sort` |
| `gv_unpack` | `gv_unpack` |
| `gv_lane_rx` | `gv_lane_rx`, one per input lane |
| `gv_link_events` | `gv_link_events` |
| `gv_readout`, and `gv_ram_1r1w` under it | `gv_readout` |
| `gv_csr`, `gv_csr_decode`, `gv_csr_counters`, `gv_rate`, `gv_spy`, and `gv_ram_1rw` under it | `gv_csr` |
| `gv_model_bank_tables` | `gv_model_bank_tables`, one per bank |
| `gv_model_bank_window` | `gv_model_bank_window` |
| `gv_swap` | `gv_swap` |
| `gv_side_band`, and `gv_delay` under it | `gv_side_band` |

Every output of a unit that feeds another unit is driven by a register, with
at most a select or an enable gate behind it, so the 30 % port delays of the
SDC budget every path between units (design notes, section 5). `make synth`
times the arrival of each such output in both netlists and fails on one
later than the input delay, unless `syn/report.py` lists it with a reason. It
lists the SWAP_CTRL refusal of `gv_swap` only, an APB path that the interface
specification makes combinational. The synthesis of the whole block keeps every
unit instance as a module of its own for this check (`SYNTH_KEEP_MODULES` in
`syn/config.mk`). In the last `make synth-lanes-8` every other unit output
arrived within 496.1 ps of the 562.8 ps input delay, and the worst whole path
between two units, from `gv_sort` into the pT product of `gv_pair_mass`, had
+408.1 ps of setup slack at WC.

Once a unit's clock tree is built, its port delays count from the clock at its
own register clock pin that the clock reaches first (`syn/io_budget.tcl`), in
the flow after the tree and in the routed timing, because in the block the
neighbouring flops hang on the same balanced clock. Before that change the
inputs counted from the ideal edge while the unit's flops sat 130 to 350 ps
behind it, so every input that goes straight into a flop needed a hold delay as
long as the tree: the layouts of `gv_sort` and `gv_unpack` stopped in the hold
repair at the buffer limit with -154.8 ps and -107.7 ps left. The units routed
before the change were timed again from their routed netlists with the new
budget (`make pnr-sta-<unit>`), and the figures below are those. After the
clock tree, repair runs from `syn/cts_repair.tcl` without the flow's cap of 20 %
added buffers.

The table below gives each unit of the 8-lane build of release 1.1 per
instance, from `make synth-lanes-8` and `syn/report.py`. Where the instances
of a unit differ after synthesis, the largest is given. Flops count the library
flip-flop cells, and the synchronous reset gate in front of a flop counts as
logic. A second table below gives the 32-lane build.

| Unit | Instances | Cells each | Area each (um2) | Flops each | Macros each |
|---|---|---|---|---|---|
| `gv_tree_lane` | 8 | 64,053 | 6,088.6 | 639 | 0 |
| `gv_lane_tables` | 8 | 51,230 | 9,622.7 | 6,669 | 22 |
| `gv_pair_slice` (`gv_pair_entry` and `gv_pair_mass`) | 24 | 10,510 | 1,280.5 | 575 | 0 |
| `gv_csr` with `gv_rate` and `gv_spy` | 1 | 60,251 | 99,727.2 | 10,055 | 28 |
| `gv_model_bank_tables` | 2 | 41,447 | 5,614.4 | 7,472 | 0 |
| `gv_menu_feat_cut` | 1 | 39,466 | 3,846.5 | 539 | 0 |
| `gv_menu_score_trig` (`gv_menu_score_cut` and `gv_menu_trig`) | 1 | 37,456 | 3,953.0 | 212 | 0 |
| `gv_final` | 1 | 29,225 | 3,372.6 | 2,520 | 0 |
| `gv_sort` | 1 | 27,123 | 5,206.0 | 8,564 | 0 |
| `gv_feat` own logic | 1 | 19,651 | 3,268.3 | 5,645 | 0 |
| `gv_unpack` | 1 | 11,844 | 2,044.0 | 3,468 | 0 |
| `gv_lane_rx` | 8 | 8,446 | 1,351.8 | 1,953 | 0 |
| `gv_score` | 1 | 6,140 | 873.4 | 392 | 0 |
| `gv_readout` | 1 | 2,108 | 834.6 | 327 | 2 |
| `gv_model_bank_window` | 1 | 1,577 | 252.3 | 399 | 0 |
| `gv_side_band` (three `gv_delay`) | 1 | 1,282 | 408.6 | 1,066 | 0 |
| `gv_link_events` | 1 | 1,027 | 146.9 | 195 | 0 |
| `gv_swap` | 1 | 858 | 102.2 | 61 | 0 |
| Block (`gv_top`) | 1 | 1,555,947 | 301,818.4 | 136,275 | 206 |

The table below gives the 32-lane build of release 1.1 in the same way, from
`make synth-lanes-32` and `syn/report.py`. The units whose size does not
depend on the number of lanes are within 1 % of their 8-lane figures and
are left out.

| Unit | Instances | Cells each | Area each (um2) | Flops each | Macros each |
|---|---|---|---|---|---|
| `gv_tree_lane` | 32 | 64,144 | 6,091.9 | 639 | 0 |
| `gv_lane_tables` | 32 | 51,340 | 9,626.3 | 6,669 | 22 |
| `gv_csr` with `gv_rate` and `gv_spy` | 1 | 60,445 | 99,729.4 | 10,055 | 28 |
| `gv_score` | 1 | 20,635 | 2,779.5 | 400 | 0 |
| `gv_model_bank_window` | 1 | 5,742 | 908.2 | 1,455 | 0 |
| Block (`gv_top`) | 1 | 4,336,236 | 680,685.2 | 312,731 | 734 |

## Measured results

The figures below were measured by the make target named with each.

| Target | Requirement | Measured | Target |
|---|---|---|---|
| Natural latency, marker to accept | at most 60 clocks, zero variation | 58 clocks (108.8 ns), variation 0, on axis-only and on mixed ensembles | `make test` (tests `latency_58` and `latency_58_mixed`) |
| LATENCY at 255 | exact | 255 clocks, variation 0, on axis-only and on mixed ensembles | `make test` (tests `latency_255` and `latency_255_mixed`) |
| Sustained rate, one event every 8 clocks | 200,000 events, none dropped | 200,000 events on a mixed axis and oblique ensemble (`hybrid_uniform_s20`, 72,049,908 oblique node evaluations), none dropped, every decision and record matched, in 731 s. In the same `make test-full` nine of the eleven long traffic forms passed and the two of the minimum build (`physics_min`, `physics_min_daq_block`) did not run, because their harness build, at low priority on a loaded machine, passed the 900 s build limit. Release 1.0: 12 of 12 in 8 min 27 s | `make test-full` |
| Mass-squared relative error, both pT above 8 LSB | at most 2^-7 | 2^-9.68 (1.22e-3) worst over 1,039,050 pairs, every code bit-exact to the specification | `make mass` |
| Fixed-point accept against a float64 evaluation | at least 99.8% of events | 105,000 of 105,000 events agree (100.000%) over ten ensembles, 85,000 of them on ensembles with oblique nodes (oblique-only, mixed, corner values and the boosted ensemble with 126 two-feature nodes), no disagreement; 1,031 s on a loaded machine | `make agreement` |
| Line and branch coverage | at least 90% of the RTL's lines and branches, every exclusion with a reason | Release 1.1: 1,000 of 1,043 points (95.9%), every RTL file at 100% of its reachable points, 43 points excluded (constant functions evaluated only at elaboration, and the mass segment guard that the index cannot reach); toggle 171,175 of 174,720 bits (98.0%), collected without the top-level runs and the tree unit test (test plan, section 6.1); in the last `.ci/run`, on eight cores. The held two-core CI run before the review changes gave 996 of 1,039 points. Release 1.0: 928 of 962 points (96.5%) | `make coverage` |
| Cover points | every point of the test plan hit | Release 1.1: 136 of 136 hit, in the last `.ci/run` and in the held two-core CI run above. Release 1.0: 117 of 117 | `make coverage` |
| Formal proofs (SymbiYosys) | unbounded where possible, a bounded proof states its depth | The 11 tasks of `make formal` pass: swap (tags of 4 bits, 4 events in flight), APB refusals, readout (4 records), menu queue (31 s), rule counts (4 rules, W up to 256, 92 s), latency line (LATENCY_MAX 255, LATENCY 58 to 255, 217 s) and lane frame stores (full size, a start word never finds more than three of the four slots taken) proved unbounded; times from the last `make ci` of release 1.0 on two cores. In release 1.1 the 11 tasks passed again and the node sweep of `gv_tree_node` passed (65,536 weight pairs, 134 cases each, 42 s with its build) in `make formal` on a loaded machine. The 12 lemma tasks of the node compare pass, each within 45 s on one core and 106 s in all (test plan, section 4.5) | `make formal` |
| Mutants (deliberate test bugs) | 30 one-line faults, at most two waived | Release 1.1: 124 rows, all passed in 44.2 minutes in the held two-core CI run above, beside the other checks: 109 killed by their tests and 15 proved equivalent, the proofs taken from the proof record, none survived. M22 and M107, then still named in `dv/mutants/waivers.txt`, were killed by the tree testbench on its first seed, by assertions of the table window, and are no longer waived (mutant notes, section 5). Release 1.0: 110 rows, 98 killed, 10 proved, 2 waived | `make mutants` |
| Slow-corner setup slack at 533 MHz, 32-lane build, before placement | not negative | Release 1.1: +397.3 ps, register to register from `gv_sort` into the pT product of `gv_pair_mass`; TNS 0, no failing endpoint, one endpoint below +400 ps. The reset paths to the output ports that interface section 16 requires have +405.0 ps or more. No path runs from an event or lane input to an output port | `make synth-lanes-32` |
| Fast-corner hold slack, 32-lane build, before placement | not negative | Release 1.1: +1.8 ps at BC, from a read address flop of `gv_readout` into its RAM macro; +2.6 ps at WC; TNS 0 at both | `make synth-lanes-32` |
| Worst path through a tree node's combine stage, 32-lane build, before placement | not negative | +669.0 ps at WC, from a weight register of the level-5 node of lane 30 into its leaf address register `leaf_r` | `make synth-lanes-32` (`combine.rpt`) |
| Unit outputs into other units, 32-lane build | not later than the 30 % input delay (562.8 ps), or listed with a reason | Not met. The level-0 read enable, bank and address outputs of every `gv_tree_lane` reach its lane tables at 572.1 to 611.7 ps (159 pins, whole-path slack +881.7 ps or more), most likely because the tree start from `gv_feat` fans out to every lane (known issues). Every other unit within 488.6 ps (`gv_lane_tables` into `gv_model_bank_window`); the listed SWAP_CTRL refusal at 655.5 ps, whole-path slack +530.1 ps. 2,637 pins held constant by tie cells are left out | `make synth-lanes-32` |
| Cells, area, flops and macros, 32-lane build | | Release 1.1: 4,336,236 cells, 680,685.2 um2, 312,731 flops, 734 macros (per unit in the layout section); flow 2 h 01 min 50 s at 11.54 GB peak, and 2 h 21 min 08 s at 17.65 GB with the timing, beside a CI run, unit and top-level test runs and mutant proofs. Release 1.0 before the reset gates: 2,263,720 cells, 400,702 um2, 350 macros in 3 h 05 min at 6.17 GB | `make synth-lanes-32` |
| Slow-corner setup slack at 533 MHz, 8-lane build, before placement | not negative | +408.1 ps, register to register from `gv_sort` into the pT product of `gv_pair_mass`; TNS 0, no failing endpoint, no endpoint below +400 ps. The reset paths to the output ports that interface section 16 requires have +462.9 ps or more. No path runs from an event or lane input to an output port. Release 1.1 with every active-low synchronous reset a library gate behind its own kept buffer (`syn/cells_dff.v`); the same figures as the run before it from the same RTL. Before the kept buffers the reset gates missed by -2,287.0 ps (known issues) | `make synth-lanes-8` |
| Fast-corner hold slack, 8-lane build, before placement | not negative | +1.8 ps at BC, from a read address flop of `gv_readout` into its RAM macro; +2.6 ps at WC; TNS 0 at both | `make synth-lanes-8` |
| Worst path through a tree node's combine stage, 8-lane build, before placement | not negative | +694.8 ps at WC, from a weight register of the level-5 node of lane 1 through its Booth rows, carry-save tree and sign into the leaf address register `leaf_r` (1,162.2 ps of arrival in the 1,876 ps period) | `make synth-lanes-8` (`combine.rpt`) |
| Unit outputs into other units, 8-lane build | not later than the 30 % input delay (562.8 ps), or listed with a reason | Worst arrival 496.1 ps (`gv_lane_tables` into `gv_model_bank_window`); `gv_tree_lane` 440.6 ps into its lane tables. Listed: the SWAP_CTRL refusal of `gv_swap` into `gv_csr` at 724.5 ps, whole-path slack +484.0 ps. 2,157 pins held constant by tie cells are left out | `make synth-lanes-8` |
| Cells, area, flops and macros, 8-lane build | | 1,555,947 cells, 301,818.4 um2, 136,275 flops, 206 macros (per unit in the layout section); flow 49 min 50 s at 4.36 GB peak, and 54 min 37 s at 6.65 GB with the timing, beside one CI run held to two cores, a netlist harness build and small proof runs. The run before it of the same RTL: 39 min 55 s and 4.36 GB beside one CI run | `make synth-lanes-8` |
| Netlist simulation | the netlist passes one top-level test and leaves reset from x with every control output known | Passed. Top-level test on the 8-lane netlist of release 1.1 (`make synth-lanes-8`, 1,555,741 cells, 176 pair-table and leaf macros preloaded) in Icarus: reset from x with every control output known from the edge after the first reset edge, both oblique ensembles and the run constants over APB (configuration ended at edge 15,544), then 210 events at one every 8 clocks on all eight lanes with CRC errors, late lanes and a swap armed on a tag; every decision matched at its exact edge and every DAQ record the C++ model, 17,477 edges. Build 315.5 s and 15.4 GB, run 2 h 12 min 49 s and 5.2 GB beside the two fault copies and a CI run. Fault checks on copies of the same netlist, one deliberate test bug each: `T=top_mutant` (an inverter on the D pin of `line_accept_r[0]` in `gv_final`) failed at edge 15,624 with accept 0 where the model expected 1 for the first event (tag 0xff70), and `T=top_mutant_raw` (one on trigger bit 5 of `gv_menu_trig`) failed at edge 15,627 on beat 0 of the first DAQ record (0x...8faf against 0x...8f8f), both before the clean run's end; builds 308.3 s and 259.6 s at 15.4 GB, runs 73 min 15 s and 74 min 23 s at 5.2 GB. From earlier netlists: final, readout, menu, score, sort, link_align and spy pass their own testbenches on seed 1, and ten unit netlists leave reset from x in Icarus with their control outputs known | `make gls T="top top_mutant top_mutant_raw"`, and `T=top_mutant` again by `dv/scripts/gls.py --test top_mutant` (known issues) |
| `gv_score` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +432.7 ps at WC and +910.6 ps at BC, hold +24.2 ps at BC and +33.1 ps at WC, TNS 0, 0 DRC violations; 7,910 cells with taps and clock tree, 1,001.1 um2, 45.3 % utilization, 25,243 um of wire; 1 h 15 min and 2.83 GB peak on 2 threads at low priority on a loaded machine, laid out with the port budget of `syn/io_budget.tcl` | `make pnr UNIT=gv_score` |
| `gv_pair_slice` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +19.5 ps at WC and +709.4 ps at BC, hold +31.2 ps at BC and +65.2 ps at WC, TNS 0, 0 DRC violations; 11,246 cells with taps and clock tree, 1,323.1 um2, 41.1 % utilization, 31,453 um of wire; 40 min and 3.65 GB peak on 2 threads of a loaded machine. Laid out before the budget change, when its routed timing gave +138.7 ps of setup slack at WC: its inputs now arrive later by the insertion delay of its first flop | `make pnr UNIT=gv_pair_slice`, timing again with `make pnr-sta-gv_pair_slice` |
| `gv_lane_rx` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +383.5 ps at WC and +879.7 ps at BC, hold +46.0 ps at BC and +92.0 ps at WC, TNS 0, 0 DRC violations; 10,096 cells with taps and clock tree, 1,494.4 um2, 44.7 % utilization, 42,316 um of wire; 1 h 30 min and 4.11 GB peak on 2 threads of a loaded machine, with the flow's own hold repair (before `syn/cts_repair.tcl`), which it passed | `make pnr UNIT=gv_lane_rx`, timing again with `make pnr-sta-gv_lane_rx` |
| `gv_readout` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +351.7 ps at WC and +553.6 ps at BC, hold +29.1 ps at BC and +104.2 ps at WC, TNS 0, 0 DRC violations; 4,468 cells with 1,411 hold buffers, 461.5 um2 of cells and 561.8 um2 of its 2 macros, 47.3 % utilization, 16,988 um of wire; 31 min and 2.14 GB peak on 2 threads of a loaded machine. The first run stopped in the flow's hold repair at its buffer cap (-77.2 ps left) | `make pnr UNIT=gv_readout`, timing again with `make pnr-sta-gv_readout` |
| `gv_swap` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +165.0 ps at WC and +483.0 ps at BC, hold +60.5 ps at BC and +111.4 ps at WC, TNS 0, 0 DRC violations; 981 cells with taps and clock tree, 105.3 um2, 45.9 % utilization, 2,358 um of wire; 29 min and 1.24 GB peak on 2 threads of a loaded machine | `make pnr UNIT=gv_swap`, timing again with `make pnr-sta-gv_swap` |
| `gv_link_events` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +748.2 ps at WC and +1,060.0 ps at BC, hold +45.0 ps at BC and +90.1 ps at WC, TNS 0, 0 DRC violations; 1,103 cells, 148.7 um2, 48.0 % utilization, 2,851 um of wire; 8 min and 1.29 GB peak on 2 threads of a loaded machine | `make pnr UNIT=gv_link_events`, timing again with `make pnr-sta-gv_link_events` |
| `gv_side_band` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +1,042.9 ps at WC and +1,190.0 ps at BC, hold +29.3 ps at BC and +57.3 ps at WC, TNS 0, 0 DRC violations; 1,855 cells with 412 hold buffers, 416.1 um2, 47.6 % utilization, 2,228 um of wire; 25 min and 1.77 GB peak on 2 threads of a loaded machine. The first run stopped in the flow's hold repair at its buffer cap (-79.3 ps left). Laid out from a layout-only copy of the three lines, whose valid output was the delayed data bit rather than the reset valid that the RTL module now drives | `make pnr UNIT=gv_side_band`, timing again with `make pnr-sta-gv_side_band` |
| `gv_model_bank_window` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +701.2 ps at WC and +1,040.2 ps at BC, hold +47.0 ps at BC and +93.2 ps at WC, TNS 0, 0 DRC violations; 3,061 cells with 610 hold buffers, 355.4 um2, 58.5 % utilization, 9,197 um of wire; 29 min and 3.14 GB peak on 2 threads of a loaded machine. The first run stopped in the flow's hold repair at its buffer cap (-64.2 ps left) | `make pnr UNIT=gv_model_bank_window`, timing again with `make pnr-sta-gv_model_bank_window` |
| `gv_unpack` of the 8-lane build at 533 MHz after detailed route | no negative setup or hold slack at WC and BC, no router DRC violation | setup +729.9 ps at WC and +1,039.6 ps at BC, hold +20.4 ps at BC and +27.9 ps at WC, TNS 0, 0 DRC violations; 19,146 cells with taps, clock tree and 3,391 hold buffers, 2,507.3 um2, 31.3 % utilization, 184,381 um of wire; 1 h 39 min and 7.28 GB peak on 2 threads at low priority beside a CI run, laid out with the port budget of `syn/io_budget.tcl`. The sixth attempt; the earlier ones are in the known issues | `make pnr UNIT=gv_unpack` |

The 8-lane build was synthesized from the RTL of release 1.1, with oblique
splits, the event fields reset and every active-low synchronous reset mapped
as a library gate behind its own kept buffer (`syn/cells_dff.v`). The layout
figures predate that mapping and oblique splits. The 32-lane build was
synthesized from the same RTL. Neither build has been synthesized since the
side band became the RTL module `gv_side_band` (the same three lines), since
the marker qualifier of the event bank in `gv_swap` (one gate), or since the
assertion and comment changes that followed the design review. Every
synthesis run shared the machine with other runs, so its run time is longer
than on an idle machine.

The cells of each unit of both builds are listed in the layout section. In
the 32-lane build the 32 tree lanes and their lane tables take 85 % of the
cells, and `gv_score` and the table window grow with the number of lanes.

## Known issues

- In the 32-lane build of release 1.1 (`make synth-lanes-32`, one attempt)
  the level-0 read outputs of every `gv_tree_lane` (read enable, bank and the
  low three address bits) reach its lane tables at up to 611.7 ps, later than
  the 562.8 ps input delay with which `gv_lane_tables` is laid out, so the two
  layouts would not cover that path. The 8-lane build gives 440.6 ps for the
  same outputs. The likely cause, read from the RTL and not yet traced in the
  netlist, is the tree start, one flop of `gv_feat` whose net reaches the
  level-0 address select of all 32 lanes. The whole paths meet setup by
  +881.7 ps. The fix
  planned in the RTL is a start flop of its own in each lane, loaded one clock
  earlier, with no change in latency. The layouts of the tree lane
  (`make pnr UNIT=gv_tree_lane` and `UNIT=gv_lane_tables`) have not been run,
  and the layout figures in this README are of the RTL before oblique splits.
- The node compare of `gv_tree_node` is proved in twelve lemma tasks (test
  plan, section 4.5): the Booth rows digit by digit, the threshold and bias rows,
  each carry-save level, the sign prefix, the register stage, and the direction
  against wa * ka + wb * kb >= threshold with the default rule, given the other
  lemmas. Three joining steps are an argument on paper, not a solver result:
  that the four rows of a weight sum to the weight times the key (bitwuzla
  did not decide it in 600 s), that proved lemmas may be assumed in the joining
  task, and that the register stage and the registered compare give the rule at
  the ports. `make formal` keeps the exhaustive sweep over every weight pair,
  which checks the ports directly.
- The netlist test (`dv/gls/top_test.txt`) preloads every one of the 176
  pair-table and leaf macros of the 8-lane build from its configuration
  through their simulation models, so their APB writes are not simulated on
  the netlist. It runs one seed, and its Icarus build takes 15.4 GB, so at
  most one build can run at a time on a 23 GB machine. In the passing run,
  `make gls T="top top_mutant top_mutant_raw"` started the second fault build
  while the other two runs were still loading, because its memory check came
  before they had grown. That build was stopped before the machine ran out of
  memory, so the make target exited with one failed step, and `T=top_mutant`
  was built and run again alone beside the other two, with a 16 GB swap file
  for its build. The check before a build now subtracts what every build and
  run started by the same `make gls` will still grow by, counted at its
  measured peak (15.4 GB for a build, 5.2 GB for a run) less its resident
  set. On a 23 GB machine one fault copy can then be built beside the run
  without the fault, and the second fails its memory check with both figures
  in its step detail. Runs of another `make gls` are not counted, so the
  second fault copy is run after the first two have finished, with
  `--clean-log` naming the log of the run without the fault. The new check
  has not yet been used in a netlist run.
- The mixed ensemble of the 200,000-event run (`hybrid_uniform_s20`) vetoes
  about half of its events, so its accepts come from the other half only.
- Oblique splits roughly double the logic of the tree lanes that every
  top-level harness simulates. With toggle points, the minimum build's
  top-level runs took 740 to 900 s each on a loaded machine, so toggle
  coverage is collected only by the unit testbenches other than the tree
  testbench (test plan, section 6.1). The held two-core CI run of release 1.1
  took 1 h 30 min 25 s of CI's 120 minutes, before the assertions that the
  design review added, and has not been measured since. The last `.ci/run`,
  on eight cores beside the 32-lane synthesis, took 32 min 26 s (`make ci`:
  1,935 s wall, 9,760 s user, 2.87 GB peak).
- 533 MHz is shown before placement only. The 8-lane and 32-lane netlists of
  release 1.1 (`make synth-lanes-8` and `make synth-lanes-32`) met setup
  (+408.1 ps and +397.3 ps) and hold (+1.8 ps at BC in both) at both
  corners. The hold margin, from a read address flop of
  `gv_readout` into its RAM macro, is with an ideal clock, and only the units
  listed below have been timed after layout.
- The block is not laid out whole, so the release check of routed timing and
  DRC is not met for it. `gv_pair_slice`, `gv_lane_rx`, `gv_readout`,
  `gv_model_bank_window`, `gv_swap`, `gv_side_band`, `gv_link_events`,
  `gv_unpack` and `gv_score` meet setup and hold at both corners after detailed route with
  no router DRC violation. The
  other units have no routed figure:
  - `gv_tree_lane` and `gv_lane_tables`, laid out until now together as the
    lane slice, and `gv_final`: two or more attempts each, listed below.
  - `gv_feat` (19,608 cells): the first two runs stopped at pin placement
    (PPL-0024, 14,280 pins; the second was 16 positions short at one track on
    four layers), and the third, at 35 % utilization, met hold after the clock
    tree with 11,469 buffers under the earlier port budget and was stopped by
    the out-of-memory killer in the first iteration of detailed route at
    9.4 GB, with 4,102 violations at 60 % of it, beside other runs.
  - `gv_sort` (27,773 cells): the first run stopped in the hold repair after
    the clock tree at the buffer limit (33,725 buffers, -154.8 ps left), against
    inputs counted from the ideal clock edge while the tree put its flops
    291 to 354 ps behind it. The second, with `syn/io_budget.tcl`, met hold
    with 8,135 buffers and finished global route, and stopped at the start of
    detailed route when the disk of the machine filled. The third, the same
    way, met hold with 8,135 buffers and was stopped in the first pass of
    detailed route after 47 minutes there, at 12.5 GB, so that the netlist
    test could run beside it.
  - `gv_unpack` (7,320 cells) has a routed figure from its sixth run (results).
    Its first run stopped at pin placement, and
    the second and third stopped in the hold repair after the clock tree at
    the buffer limit (15,712 buffers, -107.7 ps left), with inputs counted
    from the ideal clock edge. The fourth, with `syn/io_budget.tcl`, met hold
    after the clock tree with 3,391 buffers and was stopped in global route.
    The fifth met hold the same way and reached the second optimization pass
    of detailed route with 285 violations after 1 h 40 min, where the
    out-of-memory killer stopped it at 7.2 GB beside two other layouts, a
    netlist simulation and a CI run.
  - `gv_menu_feat_cut` (39,016 cells): the first run met hold after the clock
    tree with 1,833 buffers and finished global route, and stopped at the start
    of detailed route when the disk filled. The second, with
    `syn/io_budget.tcl`, needed no hold buffers after the clock tree and was
    stopped at 10 % of the first pass of detailed route, at 8.0 GB, to leave
    memory to the netlist test.
  - `gv_menu_score_trig` (37,007 cells): the first run stopped at pin placement
    (12,970 pins on two layers), and the second, with its pins on four layers,
    was stopped after detailed placement to leave memory to the others.
  - `gv_csr` (53,377 cells, 28 macros) was stopped in global placement to
    leave memory to the others, and `gv_model_bank_tables` (34,050 cells) has
    not been laid out from the current RTL.
- Paths between laid-out units are budgeted, not timed with real clock trees.
  After its clock tree each unit takes its port delays from the clock at its
  own first register clock pin (`syn/io_budget.tcl`), which assumes that the
  block's clock tree gives no neighbouring flop the clock earlier than that.
  No run checks the assumption, because the block is not laid out whole, and
  input setup and output hold are optimistic by up to the unit's own clock
  skew. Units laid out before this budget (`gv_pair_slice`, `gv_lane_rx`,
  `gv_readout`, `gv_swap`, `gv_side_band`, `gv_link_events`,
  `gv_model_bank_window`) were repaired for hold against the ideal clock edge,
  with more buffers than the budget needs, and timed again with it after route.
- The lane slice, `gv_tree_lane` and `gv_lane_tables` laid out together, has
  no routed figure after three attempts, all of the RTL before oblique splits.
  At 40 % utilization its 13,237 pins did not fit the die edge (PPL-0024), and
  at 6 % the power grid could not cover the 1.8 um channels that the macro
  placer left between macros with a 2 um halo (PDN-0179). The third attempt,
  with pins at one track, a 6 um macro halo and 27 % utilization, passed pin
  placement and the power grid and reached detailed placement after about
  3 hours on 3 threads of a loaded machine, and was stopped there. The two
  modules are now separate `make pnr` units (`UNIT=gv_tree_lane` with pins at
  one track on four layers and 27 % utilization, `UNIT=gv_lane_tables` with
  the 6 um halo), and neither has been laid out yet.
- `gv_final` (26,594 cells after synthesis) has no routed figure after two
  attempts. The first, at 40 % utilization, was stopped in detailed route
  1 h 43 min after its start with 8,742 router violations left after the
  second iteration. The second, at 30 % utilization (`PNR_UTIL_gv_final`), met
  hold after the clock tree with 2,641 buffers under the port budget before
  `syn/io_budget.tcl`, and was stopped by the out-of-memory killer in the
  first iteration of detailed route after 55 min of routing, at 9.8 GB, with
  5,264 violations at 90 % of that iteration, beside four other layouts and a
  netlist simulation on a 23 GB machine.
- The top-level test on the 8-lane netlist passed only on its fifth attempt
  (results, test plan section 5.3). The third stopped at beat 1 of the second
  DAQ record with x in the prescaled bits, because the bank and run-start
  fields of the event stayed x until the first event and synthesis merged the
  synchronous reset and hold of the prescale counters into gates that read the
  old bit on two paths. The event fields that select state are now reset
  wherever they are registered (design notes, section 6), and every
  active-low synchronous reset is mapped as a library gate in front of its
  flop (`syn/cells_dff.v`).
- The 8-lane build missed setup before placement with the reset gates in two
  attempts (best -2,287.0 ps at WC over 944 endpoints; hold +1.8 ps at BC),
  because the synthesis does not buffer and, with the reset outside the mapped
  logic, one inverter in `gv_csr` drove 936 loads (in the first attempt the
  lane counter clear drove 1,696 reset gates, -4,876.5 ps). Each reset gate now
  takes its reset through its own kept buffer (`syn/cells_dff.v`), so that ABC
  sees the loads and buffers the reset net, and both builds meet setup with
  it (results).
- Reset reaches `o_dec_*`, `o_daq_*` and the APB outputs through gates, because
  the interface specification (section 16) makes them low while reset is low.
  These paths are timed before placement, and the reset buffer tree will take
  part of their slack in layout.
- `make mutants` does not run the ten mutant proofs again while their inputs
  are unchanged. It compares the digests of each proof's files, table row and
  Yosys version with `dv/mutants/proved.tsv` and proves a row again only on a
  difference. A change to a file that the proofs read, such as `gv_pkg.sv`,
  therefore costs a run of the proofs that read it. The longest, the pairwise
  row M31, took 11 minutes on three cores, and M68, whose proof reads every RTL
  file, about 7.5 minutes on two (`dv/mutants/run.py --record-proofs`).
- `gv_menu` and `gv_model_bank` are split into parts for layout. The split is
  shown equal to the units before it by the unit and top-level tests and, for
  `gv_menu`, by its equal flop count (751), not by an equivalence proof: an eqy
  run of the old against the new `gv_menu` proved 880 points and did not finish
  within 40 minutes.
- The counters are not tested at their wrap or saturation at the top level,
  because 2^32 increments do not fit in a simulation run. The register unit
  test forces the counters near their limits.
- A design review of the RTL, every module except the two-port RAM wrapper
  and the macro models, found no fault against the interface specification.
  It led to the changes of release 1.1 after the synthesis runs (results) and
  left these points open.
  - Fanout and wire that only the 32-lane build or a layout of the whole
    block would show: the tree start flop drives the level-0 read of every
    lane, the six feature copies of `gv_feat` reach every lane, the host read
    data leaves each lane's tables through logic into the window's OR of all
    lanes (496.1 ps of the 562.8 ps input delay in the 8-lane build), the
    score adder of `gv_score` takes 65 operands per class in the 32-lane
    build, the event bank bit selects about 6,300 menu bits and 1,024
    prescale bits, and the pT of each of the two leading jets reaches 8 pair
    multipliers straight from the sort register (the worst path of the block
    before placement). The spy capture enable takes a late unit input in front
    of 3,712 flops, and the commit of `gv_swap` is formed through a chain of
    two tag compares that can never set it (a false path with +165.0 ps after
    route).
  - Assertions that restate the assignment above them: `a_write_or_read`
    (`gv_model_bank_tables`), `a_refuse_with_cmd` and `a_one_outcome`
    (`gv_swap`), `a_rule_flag` (`gv_final`) and `a_raw_idle`
    (`gv_menu_trig`). The check that a captured open reaches the spy's input
    write is made in `gv_top` only, because the register block testbench
    sends opens with no aligned read behind them.
  - `o_open_first` and `o_open_seq_ok` of `gv_link_align` reach nothing in
    `gv_top`. They are kept for the unit testbench and mutant rows M102 and
    M103. The first line of `gv_side_band` delays a constant data bit.
  - House style: most comments explain rather than label, `gv_lane_rx` and
    `gv_link_events` declare types of their own instead of taking them from a
    package, registered output ports of `gv_link_events` and `gv_mass_term`
    have no `_r`, `gv_lane_rx` uses `vd_` for verdict, `dec_` stands for both
    decode and decision, and `node_word` and `node_merge` of `gv_pkg` place
    the split-word fields at bare bit positions, in localparam columns that
    the formatter does not align.
- The reference model and the RTL are both written from the interface
  specification, so a misreading that both share would not be found. The
  pairwise unit test compares the RTL with a Python reference
  (`dv/scripts/mass_ref.py`) written together with it, so the independent check
  of the mass code is the C++ reference model at the top level.
