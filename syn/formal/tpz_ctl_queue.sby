# Picture queue and configuration ring of tpz_ctl, unbounded by k-induction
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top tpz_ctl_formal tpz_pkg.sv tpz_cfg_if.sv tpz_pic_if.sv tpz_done_if.sv tpz_ctl_defaults_pkg.sv tpz_ctl_ring.sv tpz_ctl_tables.sv tpz_ctl.sv tpz_ctl_formal.sv
# The rate tables play no part in the queue, so their outputs are left free
cutpoint w:dut.u_tables.hit w:dut.u_tables.rdata
prep -top tpz_ctl_formal
setundef -anyseq
memory_map
opt -fast

[files]
../../rtl/pkg/tpz_pkg.sv
../../rtl/if/tpz_cfg_if.sv
../../rtl/if/tpz_pic_if.sv
../../rtl/if/tpz_done_if.sv
../../rtl/ctl/tpz_ctl_defaults_pkg.sv
../../rtl/ctl/tpz_ctl_ring.sv
../../rtl/ctl/tpz_ctl_tables.sv
../../rtl/ctl/tpz_ctl.sv
../../dv/formal/tpz_ctl_formal.sv
