rtl/fetch/tpz_fetch_pkg.sv
rtl/fetch/tpz_fetch_ar.sv
rtl/fetch/tpz_fetch_rx.sv
rtl/fetch/tpz_fetch_lane.sv
rtl/fetch/tpz_fetch_ring.sv
rtl/fetch/tpz_fetch.sv
