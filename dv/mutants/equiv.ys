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

# Match by name, then prove every match over five cycles and by induction
equiv_make @BLACKLIST@ gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
