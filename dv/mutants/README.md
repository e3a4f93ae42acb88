# Planted faults

The rows of `table.tsv` are deliberate test bugs, not design changes. Each
row is one RTL line drawn once by `dv/bin/mutants draw 30 20261220` (shuf on
a seeded byte stream, alternating between a pool of control lines and a pool
of datapath lines), with its fault picked from the fixed operator list in
that script. `dv/bin/mutants run UNIT...` applies each row to a copy of the
tree under `build/mutants/` and runs the row's test there, and the product
sources are never changed. A row leaves the table only when it does not build
or its line is gone, and later draws only add rows. A fault that does not
build or that only times out in wall-clock terms is not counted as caught.

Row m14 left the table when its statement in `qm_blend_f16.v` was retimed
to another stage, and m31 was added by `dv/bin/mutants draw 1 20261221`.

`units.txt` lists the units whose rows run in CI (`make mutants`).
