rtl/tree/tpz_tree_pkg.sv
rtl/tree/tpz_tree_fs.sv
rtl/tree/tpz_tree_edge_bank.sv
rtl/tree/tpz_tree_edge.sv
rtl/tree/tpz_tree_commit.sv
rtl/tree/tpz_tree_pool.sv
rtl/tree/tpz_tree_lanes.sv
rtl/tree/tpz_tree_modes.sv
rtl/tree/tpz_tree_tt.sv
rtl/tree/tpz_tree_rdcost.sv
rtl/tree/tpz_tree_cmp.sv
rtl/tree/tpz_tree_chroma.sv
rtl/tree/tpz_tree_acc.sv
rtl/tree/tpz_tree_luma.sv
rtl/tree/tpz_tree_nxn.sv
rtl/tree/tpz_tree_fin.sv
rtl/tree/tpz_tree_eval.sv
rtl/tree/tpz_tree_reserve.sv
rtl/tree/tpz_tree_walk.sv
rtl/tree/tpz_tree.sv
