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
Rows m01, m09 and m15 left it when the store sequence of
`qm_resolve_store.v` gave way to the copy engines, and m32 to m34 were added
by `dv/bin/mutants draw 3 20261222`. Row m35 was not drawn: it is a fault
from an outside list of one-line faults that passed every test of `make ci`,
added together with the checks that catch it.

`units.txt` lists the units whose rows run in CI (`make mutants`).

## Copies and builds

Each row is applied to a copy of `rtl`, `dv` and `sw` under
`build/mutants/<id>`, and its test is built there without coverage, with the
seed 1 only. A fault changes the class header of the Verilated model in most
units, so nearly every object is compiled again, and the plain build takes
about half the CPU time of the coverage build for the same verdict. The
compiler cache in `build/ccache` hashes paths relative to the tree, so the
rows of one unit still share the objects that their faults leave unchanged.
`QM_JOBS` rows run at
once, by default every core on a machine of up to four and half of them on a
larger one. A test run stopped by its wall-clock limit prints a `TIMEOUT`
line, and the row is then reported as timed out, which fails the target
like a row that does not build.

## Survivors

A fault that no test catches is listed in `survivors.txt` with one of two
states.

| State | Meaning | What `make mutants` does |
|---|---|---|
| equivalent | the fault cannot change any output | proves it with `equiv.ys` instead of running the test |
| waived | the fault changes a value that no reader uses | runs the test and accepts a survivor |

`equiv.ys` reads the product source and the copy with the fault, flattens
both at the module that holds the fault, matches their signals by name,
merges the cells that are identical in both and proves every remaining match
(Yosys `equiv_simple`, then `equiv_induct` for those that need induction).
A proof that fails or runs past 30 minutes fails the target, as does a
survivor that is not listed. At most two rows may be waived.

Words between the state and the colon are options of the proof:
`top=MODULE` proves at an enclosing module, so that the fault's readers are
inside the proof, and any other word names a signal that is left unmatched.
