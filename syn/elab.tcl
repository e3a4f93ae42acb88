# Elaboration check: read the design, flatten, and fail on latches,
# combinational loops, undriven or multiply driven nets.
yosys -import
set top $::env(TOPMOD)
set flist [exec sh -c "grep -v '^#' rtl/qm.f | grep -v '^\$'"]
read_slang -Irtl/include --top $top {*}$flist
hierarchy -check -top $top
yosys proc
flatten
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
check -assert -noinit
