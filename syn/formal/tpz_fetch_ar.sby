# AXI read address side of tpz_fetch, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top tpz_fetch_ar_formal tpz_pkg.sv tpz_cfg_if.sv tpz_pic_if.sv tpz_fetch_pkg.sv tpz_fetch_ar.sv tpz_fetch_ar_formal.sv
prep -top tpz_fetch_ar_formal
setundef -anyseq

[files]
../../rtl/pkg/tpz_pkg.sv
../../rtl/if/tpz_cfg_if.sv
../../rtl/if/tpz_pic_if.sv
../../rtl/fetch/tpz_fetch_pkg.sv
../../rtl/fetch/tpz_fetch_ar.sv
../../dv/formal/tpz_fetch_ar_formal.sv
