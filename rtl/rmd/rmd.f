rtl/rmd/tpz_ref_subst.sv
rtl/rmd/tpz_rmd_avail.sv
rtl/rmd/tpz_rmd_pred.sv
rtl/rmd/tpz_rmd_satd.sv
rtl/rmd/tpz_rmd_sort.sv
rtl/rmd/tpz_rmd_cand_store.sv
rtl/rmd/tpz_rmd.sv
