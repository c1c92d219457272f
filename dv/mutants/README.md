# Mutants

The rows of `mutants.tsv` are deliberate test bugs: one-line RTL faults used to
check that the tests catch them. None of them is ever applied to the product.
`draw.py` draws the lines with `shuf` from a fixed random source and picks each
fault from its fixed operator list; rows are only appended, and a row leaves the
table only when it does not build or its line is gone. `run.py` applies each row
to a copy of the repository under `build/mutants/` and runs the named test; a
build error or a wall-clock time-out is not a kill. A row with a proof file in
`eqy/` is checked by that equivalence proof instead of its test, and
`waivers.txt` lists the at most two survivors accepted with a reason. `make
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

Rows M83 to M90 cover the swap unit and the register block after the arm check
moved to registered state. They were drawn separately and numbered after the
others. Row M35 has left the table because that change removed its line.
