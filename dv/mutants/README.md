# Mutants

## 1. Table

The rows of `mutants.tsv` are deliberate test bugs: one-line RTL faults used to
check that the tests catch them. None of them is ever applied to the product.
`draw.py` draws the lines with `shuf` from a fixed random source and picks each
fault from its fixed operator list. Rows are only appended. When the logic of a
row moves to another line or file, the row follows it under its own id with
the same kind of fault. A row leaves the table only when it does not build
or its line is gone.
`waivers.txt` lists the at most two survivors accepted with a reason.

The table has these columns.

| Column | Content |
|---|---|
| `id` | Row name, M01 upward |
| `unit` | Unit whose share of the rows it is, as listed in `ci_units.txt` |
| `file`, `line` | RTL file and the line the row was drawn from |
| `op` | Operator from the fixed list |
| `kind` | Control or data logic |
| `test` | Test that is to catch the fault |
| `old`, `new` | Text of the line before and after the fault |

A row is found by its old text, not by its line number, so the RTL can be
reformatted without touching the table. The text is compared with all
whitespace removed, must start a line and may run over several lines. When it
occurs more than once, the occurrence nearest the table's line number is taken,
and a tie fails the row as line gone, as does text that is not found. Only the
characters that differ between the old and the new text are replaced.
`run.py --locate` finds every row's line without running anything.

Row M72 has left the table because it does not build. It inverted the width
check of the delay line (`WIDTH == 0`), so every instance stopped elaboration
with its fatal error. The delay line has no other line that an operator applies
to outside its reset branch, so it keeps the one row M73.

Rows M51 to M82 were drawn with seed 5, one draw per file, so that every RTL
file holds at least two rows where it has enough lines.

Rows M81 and M82 were drawn in the model of the 64x25 macro. The four
single-port macro models have since become shells around one parameterized
model, and the two rows name the same lines there.

Rows M83 to M90 cover the swap unit and the register block after the arm check
moved to registered state. They were drawn separately and numbered after the
others. That change removed the line of row M35, which now inverts the
not-ahead refusal of the registered arm check.

Rows M91 to M101 were drawn with seed 7, one draw per file, after the menu and
the model bank were split into parts, for the files that then held fewer than
two rows. `gv_menu` holds only instances and wiring, so no operator applies to
any of its lines and it has no row. `gv_menu_score_cut` and `gv_menu_trig` have
two such lines each and `gv_pair` one, and every one of them now carries a row.

Rows M03, M06, M32, M36, M66 to M68, M70, M83, M98 and M99 lost their lines
when logic moved into new modules for layout. They were re-targeted, not
removed. Each keeps its id, unit, test and kind of change, now on the line
where its logic lives: M03, M66 and M67 on the marker rules and M68 on the
read sequence flag of `gv_link_events`, M06 on the reset of the registered
read flags of `gv_lane_rx` (its CRC field only), M36 and M83 on the registered
commit and DRAIN of `gv_swap`, M70 on the accept gate of the decision register
in `gv_final`, M98 on the bank hit of `gv_model_bank_tables` and M99 on the
bank read data merge of `gv_model_bank_window`. The bank hit is now written
with `!=`, so M98 turns it into `==`. The pair valid line of `gv_pair_entry`
carries M111, and no other line there takes an operator of the list, so M32
sets the delta-eta key of an invalid pair to all ones instead of 0, against
the key rule of the interface specification (section 7.1). Rows M102 to M111
were drawn with seed 8, one draw per file, in the files whose logic changed
then.

Rows M112 to M114 were placed by hand, one operator of the list each, on
lines that the reset of the event fields and the check of the marker rule
copies added or rely on. M112 takes the reset off the bank and run-start delay
line of `gv_top` (`RESET_DATA`), M113 resets the copy-0 bank of `gv_feat` to
one, and M114 lets the marker rule copy of `gv_swap` open an event without a
marker. The first two change nothing at the ports and are caught by the reset
check of the event fields in `gv_top`, the third by its check of the marker
rule copies.

Rows M115 to M127 cover the oblique splits. They were drawn with
`draw.py --since`, which draws only among the lines that differ from a git
revision (here the last commit before the feature) and every line of a new
file, one draw per file. Seed 9 drew two rows each in `gv_tree_node`,
`gv_tree_lane`, `gv_lane_tables`, `gv_model_bank_window` and `gv_ram_1rw` and
one in `gv_pkg` (M115 to M125). The changed lines of `gv_tree_lane` and
`gv_model_bank_window` hold no control line, and two control rows did not
build, so seed 10 drew one more control row each in `gv_tree_node` and
`gv_pkg` (M126, M127). The other files of the feature have no line that takes
an operator of the list outside their assertions, except the bank and
run-start delay line of `gv_top`, which already carries M112. The rows on
`gv_lane_tables`, `gv_model_bank_window` and `gv_pkg` run the `window` unit
test, which loads and reads every table through the window and checks the
tree reads, and the others run `tree` or `ram_asap7`. The two node word
functions of `gv_pkg` test the word half with the same line, so the text of
M125 and M127 runs on to the next line.

Rows M128 to M152 cover release 1.2, the track lanes and the vertex unit. Rows
M128 to M148 were drawn with seed 11 and `draw.py --since`, against the main
line as it stood before the track lanes were merged, one draw per file. Twelve
files whose logic changed in the release have a changed line that takes an
operator of the list, and each got one row (M128 to M139): `gv_ram_1rw`,
`gv_csr_counters`, `gv_csr_decode`, `gv_lane_rx`, `gv_link_align`,
`gv_link_events`, `gv_menu_feat_cut`, `gv_model_bank_tables`,
`gv_model_bank_window`, `gv_pkg`, `gv_spy` and `gv_tree_lane`. These files
already hold rows, so one row each keeps the cost of `make mutants` low. The
other changed files (`gv_csr`, `gv_csr_pkg`, `gv_feat`, `gv_final`,
`gv_link_pkg`, `gv_model_bank`, `gv_pair`, `gv_readout`, `gv_top`, `gv_unpack`
and the two new macro models) changed only in lines that no operator applies
to, or in reset branches and assertions. Four of the twelve rows did not build
(M128, M130, M138 and M139, listed below), so seed 12 drew one more row in
each of their files (M149 to M152), with the rows that did not build still in
the table so that their lines were not drawn again. M149 did not build either.
`gv_ram_1rw` keeps M77 and M78, and M78 lies on the depth match of the column
plan that came with the release.

The vertex unit is new, so it has a share of its own, unit `vertex`: two rows
each in `gv_vertex_select`, `gv_vertex_hist`, `gv_vertex_peak` and
`gv_vertex_assoc`, and one in `gv_vertex_csa`, whose only such line is the
carry of its compressor (M140 to M148). `gv_vertex` and `gv_vertex_pkg` hold
only instances, wiring and constants. The vertex rows run the `vertex` unit
testbench, which compares `gv_vertex` with a reference written from the
specification and with the C++ model.

Every other new row runs the unit testbench of its file: `ram_asap7` for the
RAM wrapper, `csr`, `link_align`, `menu`, `window`, `spy` and `tree`. M150
turns the refusal of spy word 131 in `gv_csr_decode` into a refusal of every
other word. The `csr` testbench holds no spy entry, so every spy read is
refused there whatever the word, and the row runs `spy`, which reads held
entries through the same decode and expects the refusal of word 131. The
changed lines of `gv_model_bank_tables` write and read the track table, and
the row drawn in `gv_pkg` (M137) lies in the track decode of the model-wide
table, so both run `track_params`, which loads and reads back the track table
of both banks with and without the track lanes.

Rows M153 to M164 cover the 12-lane input. They were drawn with seed 13 and
`draw.py --since` against the main line before that input, one draw per group
of files, except in `gv_unpack`, whose changed lines hold only two generate
conditions and which was drawn over the whole file. The groups are the dense
frame (`gv_lane_rx` and `gv_link_pkg`, three rows), the slots of `gv_unpack`
(one row), the sort (`gv_sort_pairs`, `gv_sort_select` and `gv_sort_group`,
three rows) and the spy pages (`gv_spy` and `gv_csr_decode`, three rows).
`gv_sort_group` has no line that takes an operator of the list. Two of the
rows did not build (M156 and M161, listed below), so seed 14 drew one more
row in each of their groups (M163 and M164). Each row runs the `input12`
configuration of its unit testbench (`link_align_input12`, `sort_input12`
or `spy_input12`), which builds the 12-lane input and so reaches the dense
lines. The sort testbench drives the unpacker ahead of the sort, so the
`gv_unpack` row runs `sort_input12`.

What changed in the table since the rows were drawn, in one place:

- Left the table: M72, M119 and M123, because they do not build. M119
  inverted the root condition of the flop levels of `gv_lane_tables`, which
  drives the root port twice and a pair port outside its range. M123 inverted
  the divide test of the macro shape pick of `gv_ram_1rw`, which leaves the
  level 3 pairs (32 x 112) in flops, and the macro plan check of the
  `ram_asap7` test then names a macro block that does not exist. M124 left
  with its proof file when its line went: the width choice of the shape pick
  of `gv_ram_1rw` gave way to a column plan of least placed area for the
  116-bit pair words.
- Left the table: M128, M130, M138, M139 and M149, because they do not
  build. M130, M138 and M139 inverted elaboration checks (the end of the spy
  window in `gv_csr_decode`, the record layout of `gv_spy` and the feature
  select of `gv_tree_lane`), so every build stops with the check's fatal
  error. M128 inverted the macro condition of `gv_ram_1rw`, which removes the
  macro block that the plan check of the `ram_asap7` test names, as M123 did.
  M149 counted the columns of the plan down, so the count wraps and Verilator
  refuses the replication of the read data over that many columns.
- Left the table: M102 and M103, because their lines are gone. They turned
  the open-first and tag-sequence strobes of `gv_link_events` into ORs. No
  unit of the block read those strobes, and they were removed with the
  outputs of `gv_link_align` that carried them when the track lanes came in.
- Came back: M35, whose line the registered arm check removed, on the line
  that now makes the not-ahead refusal; the eleven rows listed above whose
  logic moved into new modules, each under its own id on the line where its
  logic now lives; and M78, whose line went when the macro shapes of
  `gv_ram_1rw` became a table with a shape pick. It now inverts the depth match
  that admits a shape to the column plan (`SHAPE_DEPTH[s] == depth`), and
  `ram_asap7` still catches it.
- Rewritten: M32. Its original fault (the pair valid `&&` made `||`) now
  lives in `gv_pair_entry`, where row M111 carries exactly that fault, so M32
  was given the key fault described above rather than a second copy of M111.
  No other row's fault was changed.
- Text only: the line of M19 (the hold of the class sums of `gv_tree_lane`)
  became the `else` branch of the new reset of the sums, so its old and new
  text now start with `end else`; the fault is the same. The reset itself has
  no row: the RTL drops the old sum at tree 0 of every event and nothing reads
  a sum before that, so a row removing the reset would survive every test of
  the RTL. Only the netlist test (`make gls T=top`) depends on it.
  The text of M110 (`busy_r <= 1'b0;`) also matches the new reset line of the
  busy flag of `gv_final`, which lies nearer its table line, so its text now
  starts with the `else if` of the busy end. The text of M71 also matches the
  depth of the new bank and run-start delay line of `gv_top`, so it now runs
  on to the instance name `u_leaf_info`. The text of M23, M55 and M107
  follows the `decode_` names of `gv_model_bank_window`, and that of M125 and
  M127 the node word functions of `gv_pkg`, which now place the fields at
  named positions.
  The rows of `gv_lane_rx` and `gv_link_events` (M01, M02, M04 to M07, M66
  and M68) name their signals in whole words since the alignment unit took
  twelve lanes (`verdict_` for `vd_`, `word_count_r` for `word_cnt_r`, and
  the registered outputs of `gv_link_events` end in `_r`). Their text follows
  the new names, and every fault is the same.
  The text of M47 (`running_r <= 1'b1;`) also matches the reset line of the
  spy's run flag, which lies nearer its table line since the spy took the
  1.2 entry, so its text now starts with the `else if` of the release.
- Text only, for whole-word names: the lines of M25, M27, M28, M31, M34,
  M36, M38, M70, M83, M85, M91, M95 and M105 now spell their signals in
  whole words (for example `decision_accept_r` for `dec_accept_r` in
  `gv_final`, `last_position_r` for `last_pos_r` in `gv_swap` and
  `threshold` for `thr` in `gv_menu_score_cut`). Their old and new text took
  the new names, and each fault is the same.
- Survivors among these: M68 was a waived survivor when its line moved. It
  came back with its original fault (the flag's reset value set to one) and is
  now closed by a proof (section 4). M35, M72 and the other moved rows were not
  survivors when they left. Of the rows of the oblique splits, M116, M117,
  M122 and M126 are equivalent to the RTL and closed by proofs, as M124 was
  until its line went.
- Moved with their logic: M69, M71 and M112, when the three side-band delay
  lines of `gv_top` became the module `gv_side_band`. Each keeps its id, test,
  text and fault, now in that file. The first of those lines delayed a
  constant data bit with its strobe and is now a plain shift register of the
  strobe, so M69 names the depth of that register (`HOLD_DEPTH`) and still
  turns its difference of stages into a sum.
- Moved with their logic: M08 to M10, when the compare, rank and select of
  each object type in `gv_sort` became the modules `gv_sort_pairs` and
  `gv_sort_select`, with the bit count in `gv_sort_pkg`. M08 and M09 keep
  their text and fault, now in `gv_sort_select` and `gv_sort_pkg`. The row of
  M10 is now indexed by object and reads the compare input of
  `gv_sort_select` (`beaten_by[j][i] = !i_beat[...]`), and its fault still
  drops the inversion.
- Lines followed the 12-lane input: the rows of `gv_lane_rx`,
  `gv_link_align`, `gv_csr`, `gv_csr_decode`, `gv_csr_counters`, `gv_spy`,
  `gv_unpack`, `gv_sort_pkg`, `gv_vertex_select` and `gv_pkg` were given the
  lines where their text now lies. The text of M17 (`run_const_r` cleared)
  also matches a second line of `gv_csr`, and the table line keeps the reset
  line the nearer one.
- Text only: M129. The lane select of `gv_csr_counters` now also tests that
  the lane is counted and reads the lane's counter row (`counter_row(l)`), so
  the old and new text of M129 follow that line. The fault is the same.
- Left the table: M156 and M161, because they do not build. M156 turned the
  lane count check of `gv_unpack` into one that stops the 8-lane build, and
  M161 inverted the record layout check of `gv_spy`, so every build stops
  with the check's fatal error.
- Moved with their logic: M47 and M89, when the refusal check of FREEZE and
  RELEASE was repeated in `gv_spy` so that the spy could be a layout unit of
  its own. `gv_csr` now sets `spy_freeze_r` only for the completing clock of
  an accepted SPY_CTRL write, so the write condition and the FREEZE bit that
  M89 joined now meet where that register is set, and M89 turns that AND
  into an OR. M47 keeps its fault on the release branch of the run flag,
  which now tests the release that the spy accepts (`release_ok`). Both are
  killed by their tests. The lines of M46, M48, M151 and M160 moved down with
  the new check, and the table gives their new lines.

## 2. Running the rows

`make mutants` runs `run.py` on the rows of the units listed in
`ci_units.txt`. Each row is applied to its own copy of the repository under
`build/mutants/<id>/` and run against its test with
`run_tests.py --test <test> --stop-on-fail`. A row with a proof file in `eqy/`
is checked by that proof instead (section 4). `--id` and `--unit`
select rows.

The test of a row is a unit testbench, one of its configurations (named
`<unit>_<label>` after its `configs.txt`, such as `sort_input12`) or a
top-level test. A configuration is built alone, as `run_tests.py` builds it.

A row is killed when its test fails in simulation: a mismatch, an assertion or
the testbench's cycle watchdog. A kill on any seed is a kill, so the seeds of a
unit testbench run one after the other and the first failing seed ends the row.
A survivor must pass every seed. A build error, a wall-clock time-out or a
runner that gives no verdict is not a kill and fails the target, as does a
survivor that `waivers.txt` does not name.

The builds of the rows differ from those of `make test` in two ways, to keep
`make mutants` within the CPU budget of CI.

- The generated C++ is compiled at `-O0`, which takes about a fifth of the CPU
  time of the `-O2` harness build and half of the default `-Os` unit build.
  In the last run of the test rows every killed unit row failed within 22 s
  of its first seed, so the build is most of a row's time. The top-level tests run
  about four times slower at `-O0`, which still costs less than the build
  saves. A waived row runs every seed of its testbench, so every row named in
  `waivers.txt` is built at `-O1`, at which the tree testbench runs five times
  faster than at `-O0`. The file names M160 only (section 5).
- Every compile goes through ccache, with its cache in `build/ccache` and the
  repository as its base folder, so that the copies share their hits. `.ci/run`
  installs ccache. Without it on the path the rows still run, with a note that
  every build compiles in full.

The first row of each unit testbench, and of the top-level harness, is built
alone, and the other rows that use the same build start once it is done. Even
a cold cache then serves them the runtime library, the harness, the reference
model and every generated file that the fault leaves unchanged. Top-level rows start first, because theirs are the
longest builds. Rows run `JOBS` at a time, by default three for every four
cores (six on eight cores). Unit builds compile on two cores and the
top-level harness on four, and no process of a row has taken more than 0.7 GB.

## 3. Top-level rows

Eight rows are caught by a top-level test, and each builds the whole 32-lane
harness of the default build. The table gives what each runs.

| Row | Unit | Test | Run |
|---|---|---|---|
| M51 | `unpack` | `powerup` | As listed, 100 events |
| M52 | `unpack` | `powerup` | As listed, 100 events |
| M69 | `top` | `powerup` | As listed, 100 events |
| M70 | `top` | `physics` | As listed, 2,500 events |
| M71 | `top` | `powerup` | As listed, 100 events |
| M112 | `top` | `powerup` | As listed, 100 events |
| M113 | `feat` | `powerup` | As listed, 100 events |
| M114 | `swap` | `powerup` | As listed, 100 events |

`row_args.txt` gives the arguments that a row puts ahead of those of its test,
where the harness takes the first of each name. No row of the table uses it
today. Most of a `powerup` run is the loading and
read-back of the tables, so it has no shorter form.

The 8-lane build (`TREE_LANES=8`) is not used. Its harness build saves about a
fifth of the CPU time, and `powerup` fails on it without any fault, because the
table read-back expects no error on words of lanes 8 and above.

## 4. Proofs

A row with a file `eqy/<id>.eqy` is closed by that equivalence proof. Each
proof is unbounded: eqy matches the ports and registers of gold and gate and
proves each partition by induction over the matched state. The proofs read the gold
design from the repository and the gate from the row's copy. A proof file names
the repository as `../../../`, its path from a copy in `build/mutants/<id>/`.
A copy in another build folder is given the proof with that prefix replaced
by its own path to the repository.

The proofs of M12, M14 and M15 leave out the rate and spy units of `gv_csr`.
Once the reset cycle has set their registers, the instances are cut out with
`expose -evert`, so their inputs become outputs of `gv_csr` that must be proved
equal and their outputs become inputs shared by gold and gate. `read_slang`
flattens the design unless `--best-effort-hierarchy` is given, and it names
each kept module after its instance (`gv_spy$gv_csr.g_spy.u_spy`), so the
instances are selected by type pattern. Left in, the spy and its RAM arrays
gave 5,344 partitions and about 700 s per row.

The proof of M12 also matches the write enables of the control registers
(`wr_en`), so that the run-constant check is proved in a partition of its own.
Without that cut the check sat in the partition of the 76-bit rule registers,
whose induction step did not finish within 3,000 s.
Row M68 sets the read sequence flag of `gv_link_events` at reset. The flag
differs only during reset and in the clock after it, while the read valid is
low. The unpacker and the sort register it in every clock, but `gv_feat` and
the spy input stage take it only with the valid, so the block outputs cannot
differ, and the proof is run on `gv_top`. The units that never see the flag
(the alignment lanes, tree lanes, model bank, pair unit, side band, score,
menu, final stage, readout, the rate, counter and decode parts of `gv_csr`,
and the histogram, peak and association parts of the vertex unit) are read
as black boxes (`--blackboxed-module`), so they are not elaborated. The sort
groups and the two spy RAMs take more than one shape and are kept whole
instead, because a black box takes the ports of its first instance. These
cells, the track selection and the wide data registers of the feature unit,
the unpacker and the spy input stage are moved by `submod` into one cell,
which is cut out. The cut leaves no memory, and each net that crosses it is
compared once. `autoname` names the nets that cross the cut before `submod`,
which would otherwise number the unnamed ones in a different order in gold
and gate.

The registers that carry the flag or its valid (the flag and read valid of
`gv_link_events`, the event fields and valid of the unpacker and the sort) are
left out of the match, so each partition that reads the flag also holds the
valid beside it. The read valid, the unpacker valid and the sort valid also
drive the cut under names of their own, and those names are matched, so their
logic is added to every partition that reads them there (`amend`). On
release 1.2 the read valid was matched by its new `_r` name, so the earlier
proof of this row gave every partition that reads the flag the valid as a
free input. SAT induction at depth 1
proves every other partition, and a partition that holds the valid pipeline
falls through to PDR. The event fields of `gv_feat` (`u_feat.info_r`) are
proved by PDR directly, because the valid reaches them through five
registers. The spy input stage is in the cut, so its 5,504-bit register is
compared at its data input, where SAT at depth 1 proves it. The proof reads
every RTL file, so any change to the RTL runs it again.

The RAM wrapper rows M77 and M79 change a generate condition. At every shape
where the mutated condition differs from the original, the mutant does not
elaborate (a reversed part-select, or two drivers of the read data), or the
original stops with its fatal error. Their proofs take the wrapper at every
shape of the ASAP7 mapping that the block or the RAM unit tests use and at
which the mutant elaborates, one instance per shape in `eqy/gv_ram_shapes.sv`:
for M77 the tree's level 5 pairs (128 x 116), the unit test's 192 x 24,
512 x 48, 256 x 33 and 64 x 300 and the spy input arrays (2048 x 1376, and
2048 x 928 in the build without track lanes), and for M79 the readout's
128 x 128 and the unit test's 128 x 96 and 64 x 128. The macro
instances are the same in both and are cut out with `expose -evert`, so the
proof shows that every macro pin is driven alike and takes their read data as
free inputs shared by gold and gate. The pairs of levels 3 and 4 (32 and 64
x 116), the leaf rows (256 x 32) and the spy records (512 x 512) fill their
macro columns exactly, where the mutant of M77 does not elaborate. M77 took
383 s and M79 15 s on a loaded machine.
Each proof fails on a copy of its wrapper with a real fault (the single-port
read row taken from the address instead of its register, or the two-port write
data without its enable gate), which was run by hand when the proofs were
written. These two rows were first closed by SymbiYosys miters that were
bounded at 10 clocks (6 at the two spy shapes) and so did not prove them; the
miters were replaced by these proofs.
Row M78 is killed by the macro plan check of the `ram_asap7` test.

Four rows of the oblique splits change nothing that a test can see, and each
is closed by a proof of its own module.

| Row | Module | Why gold and gate agree |
|---|---|---|
| M116 | `gv_tree_node` | The prefix loop of the sign runs at spans 1, 2, 4, 8 and 16 under either bound |
| M117 | `gv_tree_lane` | The extra loop steps write direction registers 5 and 6, which do not exist |
| M122 | `gv_model_bank_window` | In the 11 bits of the word offset, adding 1024 equals taking it away |
| M126 | `gv_tree_node` | The extra increment falls at bit -2 of the first Booth row and is dropped |

Two rows of release 1.2 change nothing that a test can see either, and each
is closed by a proof of its own module.

| Row | Module | Why gold and gate agree |
|---|---|---|
| M134 | `gv_menu_feat_cut` | The extra zero entries of the padded feature vector are cut off at the top when it is assigned to the span |
| M142 | `gv_vertex_select` | A track whose pT equals the clip value gets that value as its weight either way |

Both read the module alone and prove their partitions by PDR, because SAT had
not finished after ten minutes on the 256-way feature select of the cut unit
or on the held track registers of the selection, although gold and gate are
the same logic there. Each was run by hand on a copy with a real fault (the
feature vector shifted up by one entry, the clip taken only above the clip
value plus one), and each failed.

One row of the 12-lane input changes nothing that a test can see, and it is
closed by a proof of its own module.

| Row | Module | Why gold and gate agree |
|---|---|---|
| M158 | `gv_sort_select` | At 16 objects the compare count fills the low half of the wide count, so the high half is zero and the sum is the count |

N = 16 is the only size at which the two generate conditions differ. It is
used with two leads (e/gamma of the 8-lane input, muons and taus of the
12-lane input) and with four (jets of the 8-lane input), so the proof takes
one instance of each in `eqy/gv_sort_select_leads.sv`. It was first written
with SAT induction at depth 5, which also passed a copy whose wide count adds
the low half twice. PDR fails that copy, so the proof uses PDR.

The proofs of M116 and M126 read the node alone,
and that of M117 the whole lane with its six nodes, without the assertions.
These three prove their partitions by PDR (`abc pdr` through SymbiYosys)
instead of SAT induction, because SAT ran for over five minutes on the sign
partition of the node although gold and gate are the same logic, and PDR
merges the two in its AIG. The proofs of M116, M117 and M122 were run by hand
on a copy with a real fault (the prefix loop stopped at span 8, the direction
register loaded inverted, the leaf row offset by one more word), and each
failed.

The proofs that run eqy's SAT strategy were each run once more, as `run.py`
runs them, on a copy whose gate carries a fault that is seen at the compared
ports instead of the row's fault. The fault is another row of the same file,
checked by a test, or for M77 the lowest read data bit inverted. The four
rows that leave registers out of the match were also run with a fault in the
reload of those registers. The next table gives the runs, one at a time on a machine
loaded with layouts. Every one ended in `DONE (FAIL)`.

| Row | Fault in the gate | Time |
|---|---|---|
| M12 | Row M90 (`write_ok` with OR for AND) | 47 s |
| M12 | `run_const_r` loaded on reads as well (`i_pwrite` dropped) | 49 s |
| M14 | Row M109 (`ready` with AND for OR) | 52 s |
| M14 | `clear_r` loaded with the clear bit inverted | 53 s |
| M15 | Row M88 (`in_table` and `in_spy` with AND) | 51 s |
| M15 | `read_lane_r` loaded with `page_lane` inverted | 57 s |
| M24 | Row M25 (`sat_low` with OR for AND) | 15 s |
| M31 | Row M57 (`base_row - slope_rows`) | 358 s |
| M50 | Row M28 (`reached` with OR for AND) | 122 s |
| M50 | `rule_enter_r` loaded with `history_r[0]` inverted | 48 s |
| M60 | Row M58 (`sum_shift` of `i - 1`) | 11 s |
| M77 | `o_rdata` bit 0 inverted on the macro path | 41 s |
| M79 | Row M80 (write mask of the macro tied low) | 4 s |
| M122 | Row M121 (`lane_req` with OR for AND) | 13 s |

A failing run shows only that the proof can see a fault of that kind. It
does not show that the SAT strategy proves the row's own fault soundly.

### 4.1 Proof record

A proof is run again only when one of its inputs has changed since it last
passed. `proved.tsv` holds, for every proof row, the SHA-256 digest of each
input, one input a line. The inputs are listed below.

| Input | Digest of |
|---|---|
| The proof file | Its text |
| Each source file that the proof reads | Its text in the repository. Files named in the copy are the repository's |
| `row` | The row's line of `mutants.tsv`, which with the repository file fixes the mutated file |
| `yosys` | The output of `yosys -V` |

A row whose digests all match the record is reported as `equivalent` with the
note "proved earlier, inputs unchanged", and nothing is run for it. A row with
any input changed, added or missing is proved again, and its note names the
changed inputs. The run then ends with a note that the record is out of date.
A proof that reads a file with an `` `include`` fails as an error, because the
record would not follow the included file.

`run.py --record-proofs` proves every selected proof row again and writes the
inputs of each that passes into `proved.tsv`, removing the entry of any that
does not. It is the only writer of the record. After a change to a file that a
proof reads, it is run and `proved.tsv` is committed with the change. Rows
checked by a test are never cached and run in every `make mutants`.

## 5. Results

The table holds 151 rows, of which 134 are checked by a test and 17 by a proof.
The last complete `make mutants` was run on the table of 124 rows, before
M102, M103 and M124 left, inside
`make ci` by `.ci/run` on two cores beside the other checks. All 124 rows
passed in 44.2 minutes: 109 killed by their tests and the 15 proof rows proved
(each taken from the proof record, its inputs unchanged). No row survived. The
tree testbench killed M22 and M107 on its first seed, while `waivers.txt` still
named both. The run before it, on the table of 110 rows, passed in
53.6 minutes with 98 rows killed, 10 proved and M22 and M107 surviving under
their waivers. The run prints these counts and names each survivor with its
waiver.

M22 and M107 are killed by two assertions of `gv_model_bank_window` that came
with the oblique splits, not by a difference at the block's ports.

- M22 sets the host leaf-read flag of `gv_lane_tables` at reset. In the first
  clock after reset the lane's read data then carries the leaf RAM output,
  which the macro model makes random after an idle clock, and
  `a_lane_rdata_quiet` fails. The window registers that value as response
  data while the response valid is low, and the register block passes table
  data to the APB port only with the valid.
- M107 also loads a lane's copy of the host request in clocks without a
  request, whenever the idle request address decodes to that lane. Because
  the tree testbench drives random fields on an idle request, the copy changes
  in the clock after the lane request and `a_lane_req_held` fails. The lane
  tables take their own copy of the request for the merge write, so they never
  read the changed one.

The tree testbench was also run on a copy of each mutant with its failing
assertion taken out, and it passed all three seeds for both. Within that
testbench these assertions are therefore the only check that catches either
row. No top-level test was run on them. Both rows were then taken out of `waivers.txt`, which
now holds no row, and run by id at `-O0`, the build of a row without a waiver.
The next table gives that run, two rows at a time with a compiler cache that
started empty. M107 shares the tree build and started when M22 had finished.

| Row | Killed by | Run | Where | Wall time |
|---|---|---|---|---|
| M22 | `a_lane_rdata_quiet` | `tree`, seed 1 | Lane 0 of the 4-lane single-class bench, first clock after the power-up reset | 30 s, tree build included |
| M107 | `a_lane_req_held` | `tree`, seed 1 | Lane 0 of the 8-lane bench | 21 s |

Rows M115 to M127 and the rows that moved with the oblique splits (M71, M78
and M110) were run by id. Of the test rows, M115 and M118 were killed by
`tree`, M120, M121, M125 and M127 by `window`, M71 by `powerup`, M78 by
`ram_asap7` and M110 by `final`, each on its first seed. M116, M117, M122 and
M124 survived every seed of their tests and were then proved. The tree run
of M126 timed out at 600 s on its first seed on a loaded machine, which is no
verdict, and the row was proved. The six new test rows took 336 s of CPU time
(4.1 minutes of wall time, three at a time) with a compiler cache that one tree
row had filled, so they add under six CPU minutes to `make mutants`, the first
build of the window testbench included. The proof rows add nothing while their
record is current.

The ten test rows of `link_align` (M01 to M07, M66, M67 and M104) were run by
id after the alignment unit took twelve lanes, two at a time without a compiler
cache, and `link_align` killed each on its first seed within 45 to 103 s, build
included. The proof of M68 was not run again after that change, so its record
no longer matches its inputs.

The proofs of the proof rows were last run after the oblique splits changed
the shared package and the RAM wrapper, with every proof file and the proof
record updated. M68 took 1,312 s on two cores of a loaded machine, M31 785 s,
M124 106 s, and the others at most 100 s each.

The 8-bit feature index changed the tree lane, the table window, the shared
package and the RAM wrapper. The proofs of M77, M79, M116, M117, M122 and
M126 were run again and recorded then, and each passed within 105 s. M78,
M125 and M127 were run by id and killed by `ram_asap7` and `window` on their
first seed. The proofs of M12, M14, M15 and M68 also read changed files and
were not run again, so `make mutants` proves them again.

Rows M128 to M152 and the moved row M47 were run by id, one row at a time, on
a machine that other builds kept at a load of 14 to 22 on eight cores. Every
new test row that builds was killed on the first seed of its test, by a
mismatch or an assertion, within 2 s of simulation except M131 (10 s), M136
(14 s) and M152 (116 s): M129 by `csr`, M131, M132 and M133 by `link_align`, M135
and M137 by `track_params`, M136 by `window`, M150 and M151 by `spy`, M152 by
`tree`, and M140, M141 and M143 to M148 by `vertex`. M47 was killed by `spy`
on its new line. M134 and M142 survived every seed of `menu` and `vertex` and
were then proved (section 4). No row of the release needs a waiver, and the
vertex share joined `ci_units.txt` once each of its rows was killed or proved.

The first batch of 22 rows (M47 and M128 to M148) took 2,031 s of CPU time in
47 minutes of wall time, and the second batch (M149 to M152) 584 s in 12
minutes, compiler cache shared. The rows of the release that run in `make
mutants` took about 2,080 s of wall time between them, one at a time, of which
the eight killed vertex rows took 1,069 s (60 to 254 s each, build included).
At the CPU share of the first batch that is about 25 CPU minutes, more than
the few minutes that earlier additions cost. Most of it is the build: the
vertex testbench reads the whole design, which Verilator takes about 40 s to
convert for every row, and a row whose fault changes much of the generated
C++ compiles for about three minutes at `-O0`. The two proof rows add nothing
while their record is current. A complete `make mutants` was not run after
these rows were added, so the 44.2 minutes above remain the last measured
figure for the whole share.

Release 1.2 changed inputs of every proof except M77 and M79, whose shapes
were then brought to the 1.2 arrays. Fifteen of the sixteen proof rows were
proved again and recorded, with `eqy` on two cores of a machine that other
builds kept busy. M31 took 1,612 s, M14 857 s, M77 383 s, M15 239 s, M50
230 s, M142 162 s, M12 148 s, M117 147 s, M24 100 s and the others at most
67 s each.

The proof of M68 did not pass on release 1.2, and the row was waived until
the proof was reworked (section 4). With the flag register matched, which its
`_r` name caused, 212 of 213 partitions were proved in 17 minutes and the flag
register itself failed, as it must. With the flag left out of the match, SAT
induction at depth 10 did not prove the event fields of `gv_feat`, and the
partition of the spy input stage ran for 20 minutes without a result. The
reworked proof passed when run alone with `eqy` on two cores in 212 s of wall
time and 294 s of processor time, with other builds keeping the machine at a
load of about 18 on eight cores. Of its 219 partitions the data input of the
spy input stage took 153 s of SAT and the others at most 32 s each. It was
then recorded with `run.py --id M68 --record-proofs` in 313 s, beside a
second run of the proof. Its time on an idle two-core machine was not
measured, because no idle machine was available. The same proof fails on a copy with the sequence check of M66
inverted, where PDR finds the event sequence flags and the tag sequence
strobe of `gv_link_events` not equivalent. M68 has left `waivers.txt`, which
now names M160 only.

The 12-lane input moved the lines of 41 rows. Each test row among them was run
by id, one row at a time, with the row's line found at its new place, except
M51 and M52, whose test is the top-level `powerup` and which were not run.
The other 35 were killed on the first failing seed of their test, in 4 to
72 s each with a shared compiler cache: the nine rows of `link_align`, the
three of `sort`, the fourteen `csr` rows (M129 on its new text), the five
rows that run `spy`, M125 and M127 by `window`, M137 by `track_params` and
M141 by `vertex`. The shared package changed an input of every proof except
those of M77 and M79, so the 13 other proof rows were proved again and
recorded, one at a time on two cores of a loaded machine. M31 took 327 s,
M14 95 s, M12 91 s, M142 69 s and the others at most 54 s each.

Rows M153 to M164 were run by id in the `input12` configuration of their
tests, two at a time. M153 to M155, M157, M159 and M162 to M164 were killed
on their first seed within 9 to 63 s, build included. M156 and M161 did not
build and left the table. M158 survived every seed of `sort_input12` and was
then proved (section 4). M160 survived every seed of `spy_input12`. It
widens the generate condition of a lint sink in `gv_spy`, whose one wire
(`unused_track_in`) drives nothing, so no test can see it, and it is waived
in `waivers.txt`. No proof was written for it. A complete `make mutants` was
not run after these changes.
