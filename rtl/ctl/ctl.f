rtl/ctl/tpz_ctl_defaults_pkg.sv
rtl/ctl/tpz_ctl_ring.sv
rtl/ctl/tpz_ctl_tables.sv
rtl/ctl/tpz_ctl.sv
