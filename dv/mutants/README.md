# Mutants

## 1. Table

The rows of `mutants.tsv` are deliberate test bugs: one-line RTL faults used to
check that the tests catch them. None of them is ever applied to the product.
`draw.py` draws the lines with `shuf` from a fixed random source and picks each
fault from its fixed operator list. Rows are only appended. When the logic of a
row moves to another line or file, the row follows it under its own id with
the same kind of fault. A row leaves the table only when it does not build.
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

What changed in the table since the rows were drawn, in one place:

- Left the table: M72 only, because it does not build.
- Came back: M35, whose line the registered arm check removed, on the line
  that now makes the not-ahead refusal; and the eleven rows listed above whose
  logic moved into new modules, each under its own id on the line where its
  logic now lives.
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
- Survivors among these: M68 was a waived survivor when its line moved. It
  came back with its original fault (the flag's reset value set to one) and is
  now closed by a proof (section 4). M35, M72 and the other moved rows were not
  survivors when they left.

## 2. Running the rows

`make mutants` runs `run.py` on the rows of the units listed in
`ci_units.txt`. Each row is applied to its own copy of the repository under
`build/mutants/<id>/` and run against its test with
`run_tests.py --test <test> --stop-on-fail`. A row with a proof file in `eqy/`
is checked by that proof instead (section 4). `--id` and `--unit`
select rows.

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
  `waivers.txt` is built at `-O1`. Both, M22 and M107, run the tree testbench,
  five times slower at `-O0`.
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

Five rows are caught by a top-level test, and each builds the whole 32-lane
harness of the default build. The table gives what each runs.

| Row | Unit | Test | Run |
|---|---|---|---|
| M51 | `unpack` | `powerup` | As listed, 100 events |
| M52 | `unpack` | `powerup` | As listed, 100 events |
| M69 | `top` | `powerup` | As listed, 100 events |
| M70 | `top` | `physics` | As listed, 2,500 events |
| M71 | `top` | `powerup` | As listed, 100 events |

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
design from the repository and the gate from the row's copy.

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
(the alignment lanes, tree lanes, model bank, pair unit, delay lines, score,
menu, final stage, readout, and the rate, counter and decode parts of
`gv_csr`) are moved by `submod` into one cell, which is cut out with the two
spy RAMs. The cut leaves no memory, and each net that crosses it is compared
once. The registers that carry the flag next to its valid are not matched,
and the sort valid, which also drives the cut, is added to every partition
that reads it (`amend`), so the proof sees the valid with the flag. The row's
file lies outside the cut, and the proof reads every RTL file, so any change
to the RTL runs it again. It takes about 7 min and 1.7 GB. The same proof
fails on a copy with the sequence check of M66 inverted, which the block
outputs show.

The RAM wrapper rows M77 and M79 change a generate condition. At every shape
where the mutated condition differs from the original, the mutant does not
elaborate (a reversed part-select, or two drivers of the read data), or the
original stops with its fatal error. Their proofs take the wrapper at every
shape of the ASAP7 mapping that the block or the RAM unit tests use and at
which the mutant elaborates, one instance per shape in `eqy/gv_ram_shapes.sv`:
for M77 the single-port tree levels 3 to 5 (64, 128 and 256 x 24), the unit
test's 512 x 48 and the spy's 2048 x 928 and 512 x 384, and for M79 the
readout's 96 x 128 and the unit test's 128 x 96 and 64 x 128. The macro
instances are the same in both and are cut out with `expose -evert`, so the
proof shows that every macro pin is driven alike and takes their read data as
free inputs shared by gold and gate. M77 takes about 70 s and M79 about 5 s.
Each proof fails on a copy of its wrapper with a real fault (the single-port
read row taken from the address instead of its register, or the two-port write
data without its enable gate), which was run by hand when the proofs were
written. These two rows were first closed by SymbiYosys miters that were
bounded at 10 clocks (6 at the two spy shapes) and so did not prove them; the
miters were replaced by these proofs.
Row M78 is killed by the second check of the `ram_asap7` test, whose
single-port array takes two columns of 256x32 macros.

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

The table holds 110 rows, of which 100 are checked by a test and 10 by a proof.
In the last complete `make mutants`, run inside `make ci` by `.ci/run` on two
cores beside the other checks, all 110 rows passed in 53.6 minutes: 98 killed
by their tests, the 10 proof rows
proved (each taken from the proof record, its inputs unchanged), and the two
waived rows M22 and M107 survived. The run prints these counts and names each
survivor with its waiver.

The proofs of the ten proof rows were last run when their inputs changed:
M24, M31, M50 and M60 after the outputs of the layout units were registered
(M31, the longest, in 11 min on three cores), M77 and M79 when their eqy
proofs replaced the bounded miters (about 70 s and 5 s), and M12, M14, M15 and
M68 after the version constant that the BUILD register reads changed for
release 1.0 (M68 in 515 s, the others in about a minute each).
