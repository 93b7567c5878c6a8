rtl/rmd/tpz_rmd_pkg.sv
rtl/rmd/tpz_ref_subst.sv
rtl/rmd/tpz_rmd_avail.sv
rtl/rmd/tpz_rmd_walk.sv
rtl/rmd/tpz_rmd_gather.sv
rtl/rmd/tpz_rmd_prep.sv
rtl/rmd/tpz_rmd_modes.sv
rtl/rmd/tpz_rmd_pred.sv
rtl/rmd/tpz_rmd_satd.sv
rtl/rmd/tpz_rmd_sort.sv
rtl/rmd/tpz_rmd_rank.sv
rtl/rmd/tpz_rmd_score.sv
rtl/rmd/tpz_rmd_narrow.sv
rtl/rmd/tpz_rmd_cand_store.sv
rtl/rmd/tpz_rmd.sv
