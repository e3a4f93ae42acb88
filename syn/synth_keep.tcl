# =============================================================================
# synth_keep.tcl : small layout blocks kept as modules in a unit
# =============================================================================

# Every instance of each module named in QM_SYNTH_KEEP keeps its hierarchy.
# slang names an instance's module <module>$<instance path>.
setattr -mod -set keep_hierarchy 1 {*}[lmap module $::env(QM_SYNTH_KEEP) {string cat $module {$*}}]
