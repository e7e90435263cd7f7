# Planted faults

The rows of `mutants.tsv` are deliberate test bugs: one-line faults that the
testbench must catch. They are never part of the product. `draw.py` drew the
lines with `shuf` from a fixed random source and gave each the first operator
of its fixed list that applies. `run.py` applies each row to a copy of the
repository and runs the row's test there; a row counts as killed only when that
test runs and fails. The table was committed before any run, rows leave it only
when their line is gone or the fault does not build, and later draws only add
rows.
