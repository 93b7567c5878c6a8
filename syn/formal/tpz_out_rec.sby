# Reconstruction packet builder of tpz_out, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top tpz_out_rec_formal tpz_pkg.sv tpz_fifo.sv tpz_out_port.sv tpz_out_rec.sv tpz_out_rec_formal.sv
prep -top tpz_out_rec_formal
setundef -anyseq

[files]
../../rtl/pkg/tpz_pkg.sv
../../rtl/mem/tpz_fifo.sv
../../rtl/out/tpz_out_port.sv
../../rtl/out/tpz_out_rec.sv
../../dv/formal/tpz_out_rec_formal.sv
