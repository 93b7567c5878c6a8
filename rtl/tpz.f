rtl/pkg/tpz_pkg.sv
rtl/if/tpz_cfg_if.sv
rtl/if/tpz_pic_if.sv
rtl/if/tpz_done_if.sv
rtl/if/tpz_desc_if.sv
rtl/if/tpz_ctu_if.sv
rtl/if/tpz_src_rd_if.sv
rtl/if/tpz_ds_rd_if.sv
rtl/if/tpz_slot_if.sv
rtl/if/tpz_cand_rd_if.sv
rtl/if/tpz_job_if.sv
rtl/if/tpz_commit_if.sv
rtl/if/tpz_result_if.sv
rtl/if/tpz_fs_wr_if.sv
rtl/if/tpz_fs_rd_if.sv
rtl/if/tpz_done_ctu_if.sv
rtl/mem/tpz_ram_macro_pkg.sv
rtl/mem/tpz_ram_1rw_macro.sv
rtl/mem/tpz_ram_1r1w_macro.sv
rtl/mem/tpz_ram_1rw_tiled.sv
rtl/mem/tpz_ram_1r1w_tiled.sv
rtl/mem/tpz_ram_1rw.sv
rtl/mem/tpz_ram_1r1w.sv
rtl/mem/tpz_fifo.sv
-f rtl/ctl/ctl.f
-f rtl/fetch/fetch.f
-f rtl/pre/pre.f
-f rtl/rmd/rmd.f
-f rtl/rdo/rdo.f
-f rtl/tree/tree.f
-f rtl/out/out.f
rtl/top/tpz_top.sv
