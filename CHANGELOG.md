# Changelog

## 1.0

Not yet released. This is the first release of Gravina-BDT, a fixed-latency
boosted-decision-tree trigger processor for one 533 MHz core clock on ASAP7.

### Block

The features below are listed by the sections of the interface specification
that define them.

- Events and markers (section 3): the marker rules and run enable, the tag
  sequence check, and exactly one decision per event on the decision port at
  its marker plus LATENCY.
- Lane frames (section 4): eight input lanes of 64-bit words, frames of seven
  object words and a trailer with the event tag and a CRC-16, and the fixed
  slot map.
- Alignment (section 5): frame assembly per lane, attribution of each frame
  to its event by tag and skew window, the four lane flags, and the aligned
  read of every event whether or not its lanes have delivered.
- Objects and sorting (section 6): 16 jets, 16 e/gamma, 8 muons, 8 taus and 8
  energy sums, and the leading 4 jets, 2 e/gamma, 2 muons and 2 taus by pT.
- Feature vector (section 7): 128 entries with valid bits, including the
  delta-eta, wrapped delta-phi and mass-squared code of 24 object pairs.
- Trees and scores (section 8): 256 trees of depth six in 32 tree lanes, and
  up to four 24-bit saturating class scores.
- Menu (section 9): 64 cuts on scores or features and 64 trigger bits.
- Final decision (section 10): integer prescales, veto and accept masks, and
  four trigger rules of at most N accepts in any W consecutive events.
- Latency line (section 11): every decision at exactly LATENCY clocks after
  its marker, with LATENCY from the natural latency to 255.
- Decision record and DAQ stream (section 12): three-beat records on a 128-bit
  AXI4-Stream port, a 32-record FIFO with busy hysteresis, and counted drops
  that never touch a decision.
- Model banks and swap (section 13): two banks of every model table, and a
  swap armed on an event tag under traffic with no event scored on mixed
  banks.
- Host interface (section 14): the APB4 register map, run constants, error
  counters, the table window on the inactive bank, and the C register header.
- Rate counters and spy buffer (section 15): 64 rate counters with boundary
  snapshots, and a 512-event spy buffer of inputs and decisions that freezes
  on command.
- Reset (section 16) and build options (section 17).

### Builds

- The default build, with 32 tree lanes and every option on.
- The minimum build, without the pairwise feature unit, the spy buffer and
  multi-class scoring (PAIRWISE_EN, SPY_EN and MULTICLASS_EN set to 0).

Lint, test and elaboration cover both builds. `make pnr` lays out the build
with 8 tree lanes, unit by unit.

### Verification and sign-off targets

- In CI (`make ci`): `make lint`, `make coverage` (which runs the tests of
  `make test`), `make elab`, `make mutants` and `make formal`.
- Outside CI: `make formal-all`, `make test-full` (200,000 events),
  `make agreement`, `make mass`, `make synth`, `make pnr` and `make gls`.

The measured figures of each target are given in the README.

### Known limitations

The README lists each limitation of this release with its reason under
"Known issues". In short:

- 533 MHz is not yet shown to be met after layout, and only part of the block
  has been laid out.
- No top-level test has been run on the synthesized netlist.
- Some proofs are bounded or have not finished (the alignment frame stores,
  the latency line, and the trigger rules at full size).
- Three mutants of the RAM wrappers survive and are not run in CI.
- Reset reaches some outputs through gates, as the interface specification
  requires, and this is timed only before placement.
- The reference model and the RTL are written from the same specification.
