# Gravina-BDT

Gravina-BDT is a fixed-latency boosted-decision-tree trigger processor for a
collider experiment's level-1 trigger. It takes an event every 8 clocks from
eight skewed input lanes, checks and aligns them against the start-of-event
marker, sorts the objects, builds a 128-entry feature vector, evaluates 256 trees
of depth six in 32 tree lanes, forms up to four class scores and 64 trigger bits,
applies prescales, vetoes and the accept mask, and places every decision exactly
LATENCY clocks after its marker. The block is written in SystemVerilog for one
533 MHz clock on ASAP7.

The ports, registers and behaviour are specified in `doc/interface.rst`. The
unit partition and cycle plan are in `doc/design.rst`, the review findings in
`doc/design_review.rst` and the tests in `doc/test_plan.rst`. Software sees the
block through `sw/include/gv_regs.h`.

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
- Two banks of every model table, with levels 0 to 2 in flops and levels 3 to 5
  and the leaf rows behind the RAM wrapper, and the table window on the inactive
  bank.
- The model swap armed on a tag: each event's bank from its own tag while armed,
  the commit at two in-sequence tags, the drain to the last decision of the old
  bank, cancel, and the refusal codes.
- 32 tree lanes of 8 trees, per-class scores with 24-bit saturation, 64 cuts on
  scores or features, 64 trigger bits.
- Integer prescales, veto and accept masks, four trigger rules (at most N
  accepts in any W consecutive events, W from 1 to 256) with the rule flags in
  the record, and the latency line with LATENCY from 57 to 255.
- The readout FIFO of 32 decision records, the DAQ AXI4-Stream port with busy
  hysteresis, DAQ_STATUS and the drop count.
- 64 rate counters with boundary snapshots and SNAP_SEQ, and the 512-event spy
  buffer of inputs and decisions with freeze and release.
- The APB4 register block with run constants, error counters and the table
  window, and the C register header.

## Build and test

The per-commit check is `make ci`, which runs `make lint`, `make test`,
`make elab` and `make mutants`:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the build without the pairwise unit, the spy buffer and multi-class scoring, and a check that the generated mass-squared table package matches its generator |
| `make test` | Unit testbenches and top-level harness tests on fixed seeds, from random initial state, with assertions on |
| `make elab` | Yosys `read_slang` of both builds, failing on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` for the units listed in `dv/mutants/ci_units.txt` |
| `make test-full` | The 200,000-event physics run (outside CI) |
| `make mass` | The mass-squared codes of the pairwise unit against NumPy float64 over more than a million pairs (outside CI) |
| `make agreement` | Accept bits of top-level runs against an onnxruntime float64 evaluation over 110,500 events (outside CI; `make test` runs 5,100) |
| `make synth` | Synthesis of the 32-lane and 8-lane builds in the stock ASAP7 flow from `syn/config.mk` and `syn/constraint.sdc`, slow-corner timing at 533 MHz, and cells, area and macros per unit (outside CI) |

`make test T=<name>` runs one test and `make lint-units` lints each module alone.
`.ci/run` installs the Python packages into `build/venv`, checks the tools
(Verilator 5.052, slang, Yosys 0.69, Verible, Python 3.11) and runs `make ci`.
Everything generated goes under `build/`.

## Measured results

The figures below were measured by the make target named with each.

| Target | Requirement | Measured | Target |
|---|---|---|---|
| Natural latency, marker to accept | at most 60 clocks, zero variation | 57 clocks (106.9 ns), variation 0 | `make test` (test `latency_57`) |
| LATENCY at 255 | exact | 255 clocks, variation 0 | `make test` (test `latency_255`) |
| Sustained rate, one event every 8 clocks | 200,000 events, none dropped | 200,000 events, none dropped, every decision and record matched | `make test-full` |
| Mass-squared relative error, both pT above 8 LSB | at most 2^-7 | 2^-9.68 (1.22e-3) worst over 1,039,050 pairs, every code bit-exact to the specification | `make mass` |
| Fixed-point accept against a float64 evaluation | at least 99.8% of events | 110,500 of 110,500 events agree (100.000%) over eight ensembles, no disagreement | `make agreement` |
| Mutants (deliberate test bugs) | 30 one-line faults, at most two waived | 50 rows: 42 killed, 6 proved equivalent with eqy, 2 waived | `make mutants` |
| Slow-corner setup slack at 533 MHz, 8-lane build, before placement | not negative | -32.7 ps, 18 failing endpoints, all from `i_evt_tag` through the swap arm refusal to `o_apb_prdata`; register to register +558.6 ps; hold +2.6 ps | `make synth` |
| Cells, area and macros, 8-lane build | | 1,412,436 cells, 283,470 um2, 62 macros | `make synth` |

The synthesis figures are of the block before the read-data gate change
described in the known issues. Layout has not been run: `make pnr` does not
exist yet. The 8-lane build has these cells per unit (`make synth`), which
decide how layout will be split.

| Unit | Instances | Cells each |
|---|---|---|
| `gv_model_bank`, own logic and `gv_swap` | 1 | 81,572 |
| `gv_lane_tables` (4 macros each) | 8 | 66,855 |
| `gv_pair` (24 pairs of `gv_pair_mass`) | 1 | 235,611 |
| `gv_menu` | 1 | 81,010 |
| `gv_feat`, own logic | 1 | 43,207 |
| `gv_tree_lane` | 8 | 30,715 |
| `gv_sort` | 1 | 27,879 |
| `gv_final` | 1 | 26,368 |
| `gv_rate` | 1 | 23,248 |
| `gv_spy` (28 macros) | 1 | 15,193 |
| `gv_csr`, own logic | 1 | 13,635 |
| `gv_lane_rx` | 8 | 8,398 |
| `gv_unpack` | 1 | 7,313 |
| `gv_score` | 1 | 6,239 |
| `gv_readout` (2 macros) | 1 | 2,055 |

## Known issues

- 533 MHz is not shown to be met. The 8-lane build misses by 32.7 ps before
  placement (`make synth`), on 18 paths from `i_evt_tag` through the swap arm
  refusal and PSLVERR into the read-data gate of `o_apb_prdata`. Refusals of
  writes no longer gate the read data, and the arm refusal now reads registers
  only (SWAP_CTRL writes take one wait state, interface section 13.2), so no
  path runs from an event or lane input to an output port. Neither change has
  been synthesized. The 32-lane build missed by 619 ps in
  its first timing, before the pairwise unit, the swap, the readout and the spy
  buffer were merged, on the host write data of `gv_model_bank`, which drove the
  write ports of all 32 lanes (fanout 460). Each lane now has its own copy of
  the host request.
  The 32-lane timing of the block as it stands has not been measured.
- At 8 lanes, `gv_pair` (235,611 cells), `gv_model_bank` with `gv_swap`
  (81,572), `gv_menu` (81,010), each lane's `gv_lane_tables` (66,855) and the
  own logic of `gv_feat` (43,207) are over 40,000 cells, so `make pnr` must
  split them further than unit by unit. The mass-squared tables replicated for
  the 24 pairs make up most of `gv_pair`. The coverage, formal and pnr targets
  do not exist yet, and the synthesized netlist is not simulated.
- Reset reaches `o_dec_*`, `o_daq_*` and the APB outputs through gates, because
  the interface specification (section 16) makes them low while reset is low.
  These paths are timed before placement, and the reset buffer tree will take
  part of their slack in layout.
- The ASAP7 macro models hold read data while the chip enable is low, and the
  RAM wrappers state that hold as their contract. The platform library does not
  promise it. Which readers depend on the hold has not been checked.
- Several older RTL and testbench files (for example `gv_pkg`, `gv_lane_rx`,
  `gv_link_align`, `gv_model_bank`, `gv_tree_lane` and the alignment and tree
  testbenches) are not in the Verible format of `make format-check`. Reformatting
  them would move the lines that the mutant table names.
- With markers at least 8 clocks apart a lane never holds four frames, so the
  full-store rule of the alignment is never exercised by a test.
- The reference model and the RTL are both written from the interface
  specification, so a misreading that both share would not be found. The
  pairwise unit test compares the RTL with a Python reference
  (`dv/scripts/mass_ref.py`) written together with it, so the independent check
  of the mass code is the C++ reference model at the top level.
