# Planted faults

`mutants.tsv` lists deliberate test bugs: one-line faults drawn by `draw.sh`
(lines picked with `shuf` from a fixed random source per unit, half from
control logic, the operator from the fixed list in `apply.py`). `run.sh`
applies each to a copy of the repository and runs the test named in its row
there; the product source is never changed. A fault is killed when that test
fails, including by its cycle watchdog; a build error is not a kill. Rows are
added by later draws or written by hand for new logic, each with the next
free id, and a row leaves only if it does not build or its line is gone.
`waivers.txt` names the survivors that are waived (at most two), each with
its reason. A row whose test is `equiv:<module>` names a fault that
no test can catch because it changes nothing: `run.sh` proves the changed
module equivalent to the original with Yosys's equivalence passes, and a
fault that is not proved equivalent counts as a survivor.
