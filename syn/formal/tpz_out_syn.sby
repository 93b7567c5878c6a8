# Syntax packet builder of tpz_out, unbounded by k-induction
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top tpz_out_syn_formal tpz_pkg.sv tpz_fifo.sv tpz_out_port.sv tpz_out_mpm.sv tpz_out_syn.sv tpz_out_syn_formal.sv
prep -top tpz_out_syn_formal
setundef -anyseq

[files]
../../rtl/pkg/tpz_pkg.sv
../../rtl/mem/tpz_fifo.sv
../../rtl/out/tpz_out_port.sv
../../rtl/out/tpz_out_mpm.sv
../../rtl/out/tpz_out_syn.sv
../../dv/formal/tpz_out_syn_formal.sv
