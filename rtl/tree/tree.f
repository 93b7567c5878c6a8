rtl/tree/tpz_tree_nbr.sv
rtl/tree/tpz_tree_sched.sv
rtl/tree/tpz_tree_walk.sv
rtl/tree/tpz_tree_fs.sv
rtl/tree/tpz_tree.sv
