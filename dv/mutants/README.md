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
mutants` runs the rows of the units listed in `ci_units.txt`; `run.py --row M51`
runs the named rows only.

The table columns are the row id, the unit, the file and line, the operator,
whether the line is control or data logic, the test that is to catch the fault,
the old text and the new text.
