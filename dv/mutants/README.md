# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line RTL faults used to
check that the tests catch them. None of them is ever applied to the product.
`draw.py` draws the lines with `shuf` from a fixed random source and picks each
fault from its fixed operator list; rows are only appended, and a row leaves the
table only when it does not build or its line is gone. `run.py` applies each row
to a copy of the repository under `build/mutants/` and runs the named test; a
build error or a wall-clock time-out is not a kill. A row with a proof file in
`eqy/` is checked by that equivalence proof instead of its test, and a row with
a file in `sby/` by that SymbiYosys miter. `waivers.txt` lists the at most two
survivors accepted with a reason. `make
mutants` runs the rows of the units listed in `ci_units.txt`, up to `JOBS` rows
at a time (4 if unset).

A row is found by its old text, not by its line number, so the RTL can be
reformatted without touching the table. The text is compared with all
whitespace removed, must start a line and may run over several lines. When it
occurs more than once, the occurrence nearest the table's line number is taken,
and a tie fails the row as line gone, as does text that is not found. Only the
characters that differ between the old and the new text are replaced.
`run.py --locate` finds every row's line without running anything, and `--id`
and `--unit` select rows.

The table columns are the row id, the unit, the file and line, the operator,
whether the line is control or data logic, the test that is to catch the fault,
the old text and the new text.

Row M72 has left the table because it does not build. It inverted the width
check of the delay line (`WIDTH == 0`), so every instance stopped elaboration
with its fatal error. The delay line has no other line that an operator applies
to outside its reset branch, so it keeps the one row M73.

Rows M51 to M82 were drawn with seed 5, one draw per file, so that every RTL
file holds at least two rows where it has enough lines. The top-level rows
(M51, M52 and M69 to M71) each build the whole top-level harness, which is by
far the longest part of a row.

Rows M81 and M82 were drawn in the model of the 64x25 macro. The four
single-port macro models have since become shells around one parameterized
model, and the two rows name the same lines there.

Rows M83 to M90 cover the swap unit and the register block after the arm check
moved to registered state. They were drawn separately and numbered after the
others. Row M35 has left the table because that change removed its line.

Rows M91 to M101 were drawn with seed 7, one draw per file, after the menu and
the model bank were split into parts, for the files that then held fewer than
two rows. `gv_menu` holds only instances and wiring, so no operator applies to
any of its lines and it has no row. `gv_menu_score_cut` and `gv_menu_trig` have
two such lines each and `gv_pair` one, and every one of them now carries a row.

Rows M03, M06, M32, M36, M66 to M68, M70, M83, M98 and M99 have left the table
because their lines are gone. The marker rules moved from `gv_link_align` into
`gv_link_events`, the pair deltas from `gv_pair` into `gv_pair_entry`, the bank
hit and the read data merge of `gv_model_bank` into its parts, and the accept
gate of `gv_top` into `gv_final`, while the lines of M06, M36 and M83 were
rewritten when the outputs of the layout units were registered. The equivalence
proof of M06 and the waiver of M68 left with them. Rows M102 to M111 were drawn
with seed 8, one draw per file, in the files whose logic changed then.
`gv_pair_entry` has only one line that an operator applies to.

The RAM wrapper rows M77 and M79 change a generate condition. At every shape
where the mutated condition differs from the original, the mutant does not
elaborate (a reversed part-select, or two drivers of the read data), or the
original stops with its fatal error. They are closed by the miters in `sby/`,
which read the wrappers and the macro models of the repository into library
`gold` and those of the mutated copy into library `gate`, place both side by
side on the same inputs through a configuration, and assert that their read
data agree whenever the wrapper defines it: in the clock after a read of a word
that was written earlier and, in the two-port wrapper, not written in the same
clock. Each task is one shape of the ASAP7 mapping that the block or the RAM
unit tests use. The macro models are read with `FORMAL` defined, which turns
their random read data after an idle or write clock into a free value. The
checks are bounded (10 clocks, and 6 for the two spy shapes of M77), because
an unbounded proof would need the RAM contents of both sides as an invariant.
Row M78 is killed by the second check of the `ram_asap7` test, whose
single-port array takes two columns of 256x32 macros.
