rtl/chk/tpz_out_chk.sv
rtl/chk/tpz_fifo_chk.sv
rtl/chk/tpz_fifo_bind.sv
rtl/chk/tpz_out_bind.sv
rtl/chk/tpz_rdo_chk.sv
rtl/chk/tpz_rdo_bind.sv
rtl/chk/tpz_ctl_chk.sv
rtl/chk/tpz_ctl_bind.sv
rtl/chk/tpz_fetch_chk.sv
rtl/chk/tpz_fetch_bind.sv
rtl/chk/tpz_tree_chk.sv
rtl/chk/tpz_tree_bind.sv
rtl/chk/tpz_pre_chk.sv
rtl/chk/tpz_pre_bind.sv
rtl/chk/tpz_rmd_chk.sv
rtl/chk/tpz_rmd_bind.sv
