rtl/out/tpz_out_port.sv
rtl/out/tpz_out_mpm.sv
rtl/out/tpz_out_syn.sv
rtl/out/tpz_out_rec.sv
rtl/out/tpz_out.sv
