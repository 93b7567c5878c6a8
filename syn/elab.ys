# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
tcl syn/macro_views.tcl
read_slang -f rtl/tpz.f --top tpz_top
hierarchy -check -top tpz_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert -noinit
stat
