# =============================================================================
# equiv.ys : planted fault against the product source, sequential equivalence
# =============================================================================
# dv/bin/mutants fills in the top module, the two file lists and the names
# left unmatched, then runs this script from the top of the tree.

read_slang -Irtl/include --top @TOP@ @GOLD@
prep -top @TOP@
flatten
memory_map
rename @TOP@ gold
design -stash gold

read_slang -Irtl/include --top @TOP@ @GATE@
prep -top @TOP@
flatten
memory_map
rename @TOP@ gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync

# Match by name, then prove every match
# Identical gold and gate cells are merged first, so the solver sees only the
# cone of the fault. Without it a datapath module takes hours.
equiv_make @BLACKLIST@ gold gate equiv
hierarchy -top equiv
opt_merge
opt_clean
equiv_simple
equiv_induct
equiv_status -assert
