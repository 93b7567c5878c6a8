rtl/chk/tpz_out_chk.sv
rtl/chk/tpz_out_fifo_chk.sv
rtl/chk/tpz_out_bind.sv
