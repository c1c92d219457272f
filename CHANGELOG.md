# Change log

## Since 1.0

- The class sums of `gv_tree_lane` are reset. Behaviour at the ports is
  unchanged. A netlist simulation started from x no longer keeps x in them.
- The port budget after the clock tree takes its delays from the SDC.
- The test and mutant runners take their own job slot back while they wait
  for a jobserver token, so a two-core CI run keeps both cores busy.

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
