# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
tcl syn/macro_views.tcl
# tpz_tree_edge is read as a black box, because its edge maps are 153,600 bits
# of flops with indexed reads and writes, and Yosys runs out of memory lowering
# them. Lint covers that module until the maps move into RAM wrappers.
read_slang --blackboxed-module tpz_tree_edge -f rtl/tpz.f --top tpz_top
hierarchy -check -top tpz_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert -noinit
stat
