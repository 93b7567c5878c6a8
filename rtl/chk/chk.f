rtl/chk/tpz_out_chk.sv
rtl/chk/tpz_out_fifo_chk.sv
rtl/chk/tpz_out_bind.sv
rtl/chk/tpz_rdo_chk.sv
rtl/chk/tpz_rdo_bind.sv
