rtl/pre/tpz_pre_grad.sv
rtl/pre/tpz_pre.sv
