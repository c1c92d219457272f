# Change log

## 1.1

BUILD reads major version 1, minor version 1 and natural latency 58.

- Oblique splits. Every node goes right when wa * ka + wb * kb >= threshold,
  on two feature entries with signed 8-bit weights and a signed 25-bit
  threshold, and a used invalid feature takes the default direction. A node of
  a release 1.0 model maps onto it as wa = 1, wb = 0 with its threshold, and
  gives the same decisions.
- The node tables of levels 1 to 5 hold sibling pairs, read one level ahead.
  Each level selects in one clock and compares in the next, so the lane result
  and every edge after it move one clock later: the natural latency is 58 and
  LATENCY runs from 58 to 255, records enter the readout FIFO at marker + 57,
  rate counters count at marker + 56 and the spy captures decisions until
  marker + 57.
- The lane tables of the table window moved to byte addresses 0x40000 to
  0x7FFFF in blocks of 2048 words, with two words per node. The model-wide
  tables keep their byte addresses from 0x30000. Byte addresses 0x10000 to
  0x2FFFF are refused. A write of one node word merges into the stored pair.
- Each tree lane has 22 SRAM macros, 16 of the new `fakeram7_64x28` and 4 of
  `fakeram7_128x64` among them.
- The class sums of `gv_tree_lane` are reset. Behaviour at the ports is
  unchanged. A netlist simulation started from x no longer keeps x in them.
- The port budget after the clock tree takes its delays from the SDC.
- Every reset gate of the library mapping takes its reset through its own kept
  buffer, so that synthesis buffers the reset nets.
- The carry-save rows of the score and node adders are planned once, by
  constant functions of gv_pkg.
- The tests that do not depend on the lane count run in an 8-lane build, which
  is also linted and elaborated.
- The netlist test runs the oblique ensembles at LATENCY 58 and preloads every
  pair-table and leaf macro; `make gls T=top_rtl` runs its RTL half.
- `gv_tree_lane` and `gv_lane_tables` are laid out as two units.
- The test and mutant runners take their own job slot back while they wait
  for a jobserver token, so a two-core CI run keeps both cores busy.
- The node compare of `gv_tree_node` is proved in twelve lemma tasks of
  `make formal`, beside its weight sweep.
- `make gls` runs the netlist and its fault copies side by side, and makes the
  trace again only when a file it reads has changed.
- `syn/report.py` gives flops per unit and the worst path through a tree node's
  combine stage.
- Before a netlist build, `make gls` counts what its builds and runs already
  started will still take, up to their measured peaks.
- No mutant row is waived.
- `make synth` times the unit outputs into other units in both builds.
- The tag compare of the event bank in `gv_swap` is qualified by a marker
  that opens an event. The bank at every marker is unchanged, and a tag left
  undriven between markers no longer makes it x in a 4-state simulation.
- The side band from the feature hold to the lane results is the RTL module
  `gv_side_band`, instantiated in `gv_top`, and is laid out as it ships. Its
  layout-only copy, whose valid output was the delayed data bit, is gone.
- `gv_top` asserts that every decision leaves at exactly its marker edge plus
  LATENCY with its event's tag, and that the feature cuts, the base score, the
  score cuts and trigger bits and the prescales take the bank chosen at their
  event's marker.

## 1.0

First release. BUILD reads major version 1, minor version 0.

- Alignment of eight skewed input lanes with CRC, tag and skew checks, the lane
  flags and the aligned read at marker + 25.
- Object sort, the 128-entry feature vector with the pairwise entries, 256
  trees of depth six in 32 tree lanes, class scores, 64 cuts and trigger bits,
  prescales, vetoes, four trigger rules and the latency line with LATENCY from
  57 to 255.
- Two model banks with the swap on a tag, the readout FIFO and DAQ stream, rate
  counters, the spy buffer and the APB4 register block with the C register
  header.
- Every output of a layout unit that enters another unit leaves on a register.
  STRAY and TRUNC step at the second edge after their word, and a table window
  access takes four wait states.

Open at this release, as the README's known issues give them: the block is
laid out unit by unit and not every unit has a routed figure, the top-level
test on the synthesized netlist has not passed, and the CI time targets are
not shown.
